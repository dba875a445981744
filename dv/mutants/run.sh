#!/usr/bin/env bash
# ============================================================================
# run.sh : Apply each mutant to a copy and run its test
# ============================================================================
#
# Usage: SIM_TEST='COMMAND' SIM_LINT='COMMAND' [MUTANT_TABLE=FILE] dv/mutants/run.sh [ID ...]
#
# Each row of the table (mutants.tsv unless MUTANT_TABLE is set) is applied to
# its own copy of the tree under build/mutants/ID. The copy's lane1 build must
# still parse and elaborate in the simulator (SIM_LINT), or the row is
# reported as not building. A surviving row whose last column begins with
# "proved:" is one that make mutants-equiv proves equal to the design, and any
# other text there is a waiver. A row whose text is not found exactly once near
# its line is reported as gone. The mutant is killed when its test fails inside
# the simulator, a cycle watchdog included. A wall-clock time-out is no kill.
#
# In checker_bugs.tsv the second column names a checker module instead of a
# kind. Such a row is caught only when the first error line of the log comes
# from a checker file (*_chk.sv) and the named checker's file is among the
# error lines, so a failure found first by the scoreboard does not count.
# Its last column holds arguments added to the test line, such as a short
# cycle watchdog, because a broken block may otherwise run to the full limit.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
window=${MUTANT_WINDOW:-150}
[[ -n ${SIM_TEST:-} ]] || { echo "run.sh: SIM_TEST is not set" >&2; exit 2; }
[[ -n ${SIM_LINT:-} ]] || { echo "run.sh: SIM_LINT is not set" >&2; exit 2; }
[[ -f $table ]] || { echo "run.sh: missing $table" >&2; exit 2; }

killed=0 survived=0 broken=0 waived=0 proved=0
while IFS=$'\t' read -r id kind file line old new test extra; do
  [[ $id == \#* || -z $id ]] && continue
  [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
  # The last column is a waiver, or in a checker row more test arguments
  checker="" waiver=${extra:-} args=""
  if [[ $kind == tg_*_chk ]]; then
    checker=$kind waiver="" args=${extra:-}
  fi
  copy="$root/build/mutants/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z rtl dv tools Makefile | xargs -0 cp --parents -t "$copy")

  # A line that moved is found again by its text within MUTANT_WINDOW lines of
  # its row's number. Text found nowhere in the window, or more than once, is
  # a gone line, so a row is never applied to some other copy of its text.
  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null)
  if [[ $current != "$old" ]]; then
    matches=$(OLD="$old" awk -v low=$((line - window)) -v high=$((line + window)) \
      'FNR >= low && FNR <= high && $0 == ENVIRON["OLD"] { print FNR }' "$copy/$file" 2>/dev/null)
    if [[ $(wc -w <<<"$matches") != 1 ]]; then
      echo "MUTANT $id $file:$line: line is gone"
      broken=$((broken + 1))
      continue
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"

  if ! (cd "$copy" && eval "$SIM_LINT -F rtl/tg_lane1.f -F rtl/macros/macros.f" >lint.log 2>&1); then
    echo "MUTANT $id $file:$line: does not build"
    broken=$((broken + 1))
    continue
  fi

  entry=$(grep -hE "^(known[[:space:]]+)?$test[[:space:]]" "$root"/dv/*/tests.list | head -n 1 | sed -E 's/^known[[:space:]]+//')
  if [[ -z $entry ]]; then
    echo "MUTANT $id: test $test is not in any tests.list"
    survived=$((survived + 1))
    continue
  fi
  mkdir -p "$copy/dv/mutant_only"
  echo "$entry $args" >"$copy/dv/mutant_only/tests.list"
  (cd "$copy" && TEST_RUN=mutant dv/run_tests.sh dv/mutant_only/tests.list >run.log 2>&1)
  result=$(cat "$copy/build/test/$test/mutant/result" 2>/dev/null || echo "FAIL 0 no result")
  log="$copy/build/test/$test/mutant/sim.log"
  if [[ -n $checker && $result != PASS* && $result != *"timed out"* ]]; then
    first=$(grep -m 1 -E '^[%*]*[[:space:]]*(error|fatal)\b' -i "$log" 2>/dev/null)
    if [[ $first != *_chk.sv:* ]]; then
      echo "MUTANT $id $file:$line: no kill by a checker in $test, first error: ${first:-none}"
      survived=$((survived + 1))
      continue
    fi
    if ! awk -v file="/$checker.sv:" 'tolower($0) ~ /^[%*]*[[:space:]]*(error|fatal)/ && index($0, file) \
        { found = 1 } END { exit !found }' "$log"; then
      echo "MUTANT $id $file:$line: $checker silent in $test, first error: $first"
      survived=$((survived + 1))
      continue
    fi
    echo "MUTANT $id $file:$line: caught by $checker in $test"
    killed=$((killed + 1))
    continue
  fi
  if [[ $result == PASS* ]]; then
    if [[ ${waiver:-} == proved:* ]]; then
      echo "MUTANT $id $file:$line: survived, proved equal by make mutants-equiv"
      proved=$((proved + 1))
    elif [[ -n ${waiver:-} ]]; then
      echo "MUTANT $id $file:$line: survived, waived ($waiver)"
      waived=$((waived + 1))
    else
      echo "MUTANT $id $file:$line: SURVIVED $test"
      survived=$((survived + 1))
    fi
  elif [[ $result == *"timed out"* ]]; then
    echo "MUTANT $id $file:$line: wall-clock time-out in $test, no kill"
    survived=$((survived + 1))
  else
    echo "MUTANT $id $file:$line: killed by $test"
    killed=$((killed + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $proved proved equal, $waived waived, $broken not building"
((survived == 0 && waived <= 2))
