#!/usr/bin/env bash
# ============================================================================
# mutant_copy.sh : Write one mutant row as a renamed module copy
# ============================================================================
#
# Usage: formal/mutant_copy.sh ID OUT_DIR
#
# The row ID of dv/mutants/mutants.tsv is applied to a copy of its file, found
# within MUTANT_WINDOW lines of its number as dv/mutants/run.sh finds it, and
# its module is renamed NAME_mutant, so that a proof harness can hold the
# design and the mutant side by side. The copy is OUT_DIR/NAME_mutant.sv.

set -uo pipefail
id=${1:?mutant ID}
out=${2:?output folder}
root=$(cd "$(dirname "$0")/.." && pwd)
window=${MUTANT_WINDOW:-150}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[[ -n $row ]] || { echo "mutant_copy: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

if [[ $(sed -n "${line}p" "$root/$file" 2>/dev/null) != "$old" ]]; then
  line=$(OLD="$old" awk -v low=$((line - window)) -v high=$((line + window)) \
    'FNR >= low && FNR <= high && $0 == ENVIRON["OLD"] { print FNR }' "$root/$file" 2>/dev/null)
  [[ $(wc -w <<<"$line") == 1 ]] || { echo "mutant_copy: $id $file: line is gone" >&2; exit 1; }
fi

name=$(basename "$file" .sv)
mkdir -p "$out"
NEW="$new" LINE="$line" NAME="$name" perl -pe \
  'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" } s/^module $ENV{NAME}\b/module $ENV{NAME}_mutant/' \
  "$root/$file" >"$out/${name}_mutant.sv"
