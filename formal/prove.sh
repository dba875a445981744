#!/usr/bin/env bash
# ============================================================================
# prove.sh : Run one proof task and report its verdict
# ============================================================================
#
# Usage: formal/prove.sh FILE[:TASK] OUT_DIR
#
# formal/FILE.sby runs with its task TASK, if one is named, in OUT_DIR/NAME,
# where NAME is FILE or FILE_TASK. Only a PASS verdict passes. A failed,
# undecided or timed-out proof, an error or a missing status is a failure.
# A Yosys equivalence script formal/FILE.ys passes only when it ends with
# every matched signal proved.

set -uo pipefail
entry=${1:?FILE[:TASK]}
out=${2:?output folder}
root=$(cd "$(dirname "$0")/.." && pwd)
file=${entry%%:*}
task=""
[[ $entry == *:* ]] && task=${entry#*:}
name=$file${task:+_$task}
sby_file="$root/formal/$file.sby"
ys_file="$root/formal/$file.ys"

mkdir -p "$out"
out=$(cd "$out" && pwd)
start=$(date +%s)

# Equivalence by induction over name-matched signals
if [[ -f $ys_file ]]; then
  (cd "$root/formal" && timeout "${PROOF_SECONDS:-1800}" yosys -q -l "$out/$name.log" "$ys_file") \
    >/dev/null 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if ((rc == 0)) && grep -q 'Equivalence successfully proven' "$out/$name.log"; then
    printf 'PASS   %-22s %-12s %5d s\n' "$name" "equivalence" "$seconds"
    exit 0
  fi
  printf 'FAIL   %-22s %-12s %5d s  %s, see %s\n' "$name" "rc $rc" "$seconds" \
    "$(grep -m 1 -E '^ERROR' "$out/$name.log" | cut -c1-80)" "$out/$name.log"
  exit 1
fi

[[ -f $sby_file ]] || { echo "FAIL   $name: missing formal/$file.sby"; exit 1; }

# The file lists of the .sby files are relative to formal/
(cd "$root/formal" && sby -f -d "$out/$name" "$sby_file" $task) >"$out/$name.log" 2>&1
seconds=$(($(date +%s) - start))
verdict=$(awk '{print $1; exit}' "$out/$name/status" 2>/dev/null)

# How the proof was closed: induction, PDR, a bounded check or covers reached
mode=$(awk '$1 == "mode" {print $2; exit}' "$out/$name/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" {print $2; exit}' "$out/$name/config.sby" 2>/dev/null)
if grep -q 'successful proof by k-induction' "$out/$name.log"; then
  how="k-induction $depth"
elif grep -q 'abc pdr) returned PASS' "$out/$name.log"; then
  how="PDR"
elif [[ $mode == cover ]]; then
  how="cover ${depth:-20}"
else
  how="bounded ${depth:-20}"
fi

if [[ $verdict == PASS ]]; then
  printf 'PASS   %-22s %-12s %5d s\n' "$name" "$how" "$seconds"
else
  printf 'FAIL   %-22s %-12s %5d s  %s, see %s\n' "$name" "${verdict:-no status}" "$seconds" \
    "$(grep -m 1 -E 'failed assertion|ERROR' "$out/$name.log" | sed 's/.*] //' | cut -c1-80)" \
    "$out/$name.log"
  exit 1
fi
