#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : Run the tests of every tests.list in parallel
# ============================================================================
#
# Usage: SIM_TEST='COMMAND' dv/run_tests.sh [tests.list ...]
#
# SIM_TEST is the simulator command of one test, from tools/tools.mk. It is
# evaluated with TOP, SEED and DUT set, and the file lists and the arguments of
# the test line are appended. Without lists, every dv/*/tests.list is read,
# the top-level one first.
#
# tests.list format, one test a line, in columns separated by blanks:
#   NAME   unique over every tests.list, also the folder build/test/NAME
#   BUILD  build file list from the repository root (rtl/tg_lane1.f), or - for none
#   TOP    testbench top module
#   FILES  testbench file list from the repository root
#   SEED   simulator seed, which also seeds the random start state
#   DUT    module whose every instance starts from a random two-state state,
#          or - for a start from X in four states
#   ARGS   the rest of the line, further simulator arguments (-GNAME=VALUE, +PLUSARG)
# The build list is read first, then the testbench list, then the macro models.
# A line that begins with the word "known" is a listed known failure, whose
# failure does not fail the run: known NAME BUILD TOP FILES SEED DUT ARGS
# Blank lines and lines that begin with # are skipped.
#
# A test passes when the simulator exits 0 within TEST_TIMEOUT seconds (600)
# and its log holds the line "TEST PASSED" and no error line.
#
# TEST_SKIP may name a file of tests that this simulator cannot run, one a
# line as NAME REASON. Those tests are left out and printed with their reason.
# TEST_SELECT may name a file of test names, one a line, and then only those
# tests run, in the order of that file. Each name must be in a list read.
#
# Every run of a test has a folder of its own, build/test/NAME/RUN, so that
# runs at once never share one. RUN is TEST_RUN when it is set, else the start
# time and the process number of the runner. build/test/NAME/last points to
# the latest run.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/test"
macros="$root/rtl/macros/macros.f"
timeout_s=${TEST_TIMEOUT:-600}
jobs=${TEST_JOBS:-$(nproc)}
run=${TEST_RUN:-$(date -u +%Y%m%d-%H%M%S)-$$}
error_re='^[%*]*[[:space:]]*(error|fatal)\b'

die() {
  echo "run_tests: $*" >&2
  exit 2
}

[[ -n ${SIM_TEST:-} ]] || die "SIM_TEST is not set; run through make test"
[[ -f $macros ]] || die "missing $macros"
[[ $run =~ ^[A-Za-z0-9_.-]+$ && $run != last ]] || die "bad run name '$run'"

# ============================================================================
# One test
# ============================================================================
run_one() {
  local name=$1 build=$2 top=$3 files=$4 seed=$5 dut=$6 args=$7
  local dir="$out/$name/$run" lists="" start rc reason=""
  rm -rf "$dir"
  mkdir -p "$dir"
  ln -sfn "$run" "$out/$name/last"
  [[ $build != - ]] && lists="-F $root/$build"
  lists="$lists -F $root/$files -F $macros"
  start=$(date +%s)
  (
    cd "$dir" || exit 2
    TOP=$top SEED=$seed DUT=$dut
    cmd="$SIM_TEST $lists $args"
    printf 'TOP=%s SEED=%s DUT=%s\n%s\n' "$top" "$seed" "$dut" "$cmd" >cmd
    eval "timeout $timeout_s $cmd" >sim.log 2>&1
  )
  rc=$?
  if ((rc == 124)); then
    reason="timed out after ${timeout_s} s"
  elif ((rc != 0)); then
    reason="exit $rc"
  elif grep -qiE "$error_re" "$dir/sim.log"; then
    reason="error in log"
  elif ! grep -qx "TEST PASSED" "$dir/sim.log"; then
    reason="no TEST PASSED"
  fi
  if [[ -z $reason ]]; then
    echo "PASS $(($(date +%s) - start))" >"$dir/result"
  else
    echo "FAIL $(($(date +%s) - start)) $reason" >"$dir/result"
  fi
}

# ============================================================================
# Test lists
# ============================================================================
cd "$root" || exit 2
# The top-level tests run longest, so they start first
if (($# == 0)); then
  set -- dv/top/tests.list $(ls dv/*/tests.list | grep -vx dv/top/tests.list)
fi

declare -A skip_reason
if [[ -n ${TEST_SKIP:-} ]]; then
  [[ -f $TEST_SKIP ]] || die "missing skip list $TEST_SKIP"
  while read -r name reason || [[ -n $name ]]; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -n $reason ]] || die "$TEST_SKIP: no reason given for $name"
    skip_reason[$name]=$reason
  done <"$TEST_SKIP"
fi

declare -A selected
select_order=()
if [[ -n ${TEST_SELECT:-} ]]; then
  [[ -f $TEST_SELECT ]] || die "missing selection $TEST_SELECT"
  while read -r name rest || [[ -n $name ]]; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -z ${selected[$name]+set} ]] || die "$TEST_SELECT: $name selected twice"
    selected[$name]=1
    select_order+=("$name")
  done <"$TEST_SELECT"
fi

names=()
skipped=()
declare -A line_of known_of
for list in "$@"; do
  [[ -f $list ]] || die "missing test list $list"
  number=0
  while IFS= read -r line || [[ -n $line ]]; do
    number=$((number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    read -r -a word <<<"$line"
    known=0
    if [[ ${word[0]} == known ]]; then
      known=1
      word=("${word[@]:1}")
    fi
    ((${#word[@]} >= 6)) || die "$list:$number: fewer than six columns"
    name=${word[0]}
    [[ $name =~ ^[A-Za-z0-9_.-]+$ ]] || die "$list:$number: bad test name '$name'"
    [[ -z ${line_of[$name]+set} ]] || die "$list:$number: test $name listed twice"
    if [[ -n ${TEST_SELECT:-} && -z ${selected[$name]+set} ]]; then
      line_of[$name]=unselected
      continue
    fi
    if [[ -n ${skip_reason[$name]+set} ]]; then
      skipped+=("$name")
      line_of[$name]=skipped
      continue
    fi
    [[ ${word[1]} == - || -f ${word[1]} ]] || die "$list:$number: missing build list ${word[1]}"
    [[ -f ${word[3]} ]] || die "$list:$number: missing testbench list ${word[3]}"
    [[ ${word[4]} =~ ^[0-9]+$ ]] || die "$list:$number: seed '${word[4]}' is not a number"
    names+=("$name")
    line_of[$name]="${word[*]}"
    known_of[$name]=$known
  done <"$list"
done
if [[ -n ${TEST_SELECT:-} ]]; then
  for name in "${select_order[@]}"; do
    [[ -n ${line_of[$name]+set} ]] || die "$TEST_SELECT: $name is in no list read"
    [[ -n ${skip_reason[$name]+set} ]] && die "$TEST_SELECT: $name is skipped in $TEST_SKIP"
  done
  names=("${select_order[@]}")
fi
((${#names[@]} + ${#skipped[@]} > 0)) || die "no tests listed"

# ============================================================================
# Parallel run
# ============================================================================
mkdir -p "$out"
for name in "${names[@]}"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  read -r -a word <<<"${line_of[$name]}"
  run_one "${word[0]}" "${word[1]}" "${word[2]}" "${word[3]}" "${word[4]}" "${word[5]}" \
    "${word[*]:6}" &
done
wait

# ============================================================================
# Summary
# ============================================================================
passed=0
failed=0
known_failed=()
for name in "${names[@]}"; do
  result=$(cat "$out/$name/$run/result" 2>/dev/null || echo "FAIL 0 no result")
  read -r verdict seconds reason <<<"$result"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    note=""
    ((known_of[$name])) && note="  (listed as a known failure)"
    printf 'PASS   %-40s %5s s%s\n' "$name" "$seconds" "$note"
  elif ((known_of[$name])); then
    known_failed+=("$name")
    printf 'KNOWN  %-40s %5s s  %s, see build/test/%s/%s/sim.log\n' "$name" "$seconds" "$reason" "$name" "$run"
  else
    failed=$((failed + 1))
    printf 'FAIL   %-40s %5s s  %s, see build/test/%s/%s/sim.log\n' "$name" "$seconds" "$reason" "$name" "$run"
  fi
done
for name in "${skipped[@]}"; do
  printf 'SKIP   %-40s %s\n' "$name" "${skip_reason[$name]}"
done
if ((${#known_failed[@]} > 0)); then
  echo "Known failures: ${known_failed[*]}"
fi
echo "$passed passed, $failed failed, ${#known_failed[@]} known"
((failed == 0 && passed + ${#known_failed[@]} > 0))
