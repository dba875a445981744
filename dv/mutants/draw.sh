#!/usr/bin/env bash
# ============================================================================
# draw.sh : Draw the mutant lines once and write mutants.tsv
# ============================================================================
#
# Usage: [MUTANT_FILES=REGEX] [MUTANT_BASE=COMMIT] dv/mutants/draw.sh COUNT SEED >> dv/mutants/mutants.tsv
#
# Candidate lines are RTL statements of the units (checkers, packages and
# interfaces excluded) that hold one of the operators below. Half of the draw
# comes from control lines (handshakes, states, credits, kill), half from the
# rest. shuf draws the lines from a seeded byte stream, so a draw can be
# repeated, and each line takes the first operator of the fixed list that
# applies to it. Later draws only append rows.
#
# MUTANT_FILES keeps the files whose path matches it, and MUTANT_BASE keeps
# the lines added or changed since that commit, so that a draw can be aimed
# at new logic. Without them every unit line is a candidate.

set -euo pipefail
count=${1:?count}
seed=${2:?seed}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# Fixed operator list: pattern@replacement, tried in this order
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' >= @ > '
  ' > @ >= '
  ' < @ <= '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' + @ - '
  ' - @ + '
  ' & @ | '
  ' | @ & '
  '(!@('
)

control_re='valid|ready|state|credit|kill|active|busy|quiet|idle|done|full|empty|stall|grant|pending|retry'

candidates() {
  git ls-files 'rtl/*/*.sv' |
    grep -vE '_chk\.sv$|_pkg\.sv$|_if\.sv$|_bind\.sv$|^rtl/(macros|top)/' |
    grep -E "${MUTANT_FILES:-.}" |
    while read -r file; do
      lines=""
      if [[ -n ${MUTANT_BASE:-} ]]; then
        lines=$(git diff -U0 "$MUTANT_BASE" -- "$file" |
          awk '/^@@/ { split(substr($3, 2), r, ","); n = (r[2] == "") ? 1 : r[2]
                       for (i = 0; i < n; i++) printf "%d ", r[1] + i }')
        [[ -n $lines ]] || continue
      fi
      awk -v f="$file" -v keep=" $lines" '
        keep != " " && index(keep, " " FNR " ") == 0 { next }
        /^[[:space:]]*\/\// { next }
        /^[[:space:]]*(module|import|input|output|parameter|localparam|typedef|assert|assume|cover|logic|wire)[[:space:]]/ { next }
        { print f "\t" FNR "\t" $0 }' "$file"
    done
}

pick() {
  local file line text op pattern replacement new
  while IFS=$'\t' read -r file line text; do
    for op in "${operators[@]}"; do
      pattern=${op%%@*}
      replacement=${op#*@}
      if [[ $text == *"$pattern"* ]]; then
        new=${text/"$pattern"/"$replacement"}
        printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$text" "$new"
        break
      fi
    done
  done
}

stream() { yes "tanager-mutants-$seed" | head -c 1048576; }

all=$(candidates | pick)
half=$((count / 2))

# shuf may stop reading early, which must not count as a failed draw
set +o pipefail
{
  grep -P "\t[^\t]*($control_re)[^\t]*\t" <<<"$all" |
    shuf -n "$half" --random-source=<(stream) | sed 's/^/control\t/'
  grep -vP "\t[^\t]*($control_re)[^\t]*\t" <<<"$all" |
    shuf -n "$((count - half))" --random-source=<(stream) | sed 's/^/data\t/'
}
