#!/usr/bin/env bash
# ============================================================================
# verilator_test.sh : Build and run one test in Verilator
# ============================================================================
#
# Usage: verilator_test.sh TOP SEED -F LIST ... [ARGS]
#
# The test runner calls this as its SIM_TEST in the test's own folder. Every
# -F list, +define+, +incdir+ and -G argument goes to the build, and every
# other + argument goes to the run. Tests with the same build share one model
# under build/verilator/HASH, which the first of them makes while the others
# wait on its lock. The model starts from random values, seeded by SEED, and
# writes its line, branch and cover point counts to coverage.dat in the
# test's folder.

set -uo pipefail

top=${1:?top}
seed=${2:?seed}
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
jobs=${VERILATOR_JOBS:-2}

build_args=()
run_args=()
while (($# > 0)); do
  case $1 in
    -F | -f)
      build_args+=("$1" "$(realpath "$2")")
      shift 2
      ;;
    +define+* | +incdir+* | -G*) build_args+=("$1"); shift ;;
    +*) run_args+=("$1"); shift ;;
    *)
      echo "verilator_test: unknown argument $1" >&2
      exit 2
      ;;
  esac
done

# ============================================================================
# Build, shared by tests with the same sources and options
# ============================================================================
# The model is rebuilt when any file it was converted from changes, as listed
# in its dependency file, or any C source of the reference model.
# The gate pass is left out (-fno-gate). It took 95% of the lane1 conversion
# and inlined under 800 signals, and the conversion declares the same line
# and branch points without it.
options=(--cc --exe --main --timing --assert --x-assign unique --x-initial unique
  --coverage-line --coverage-user -fno-gate
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --output-split 20000
  --output-split-cfuncs 2000 --top-module "$top")

# Wide-word expansion is turned off for the dispatcher testbench. With one
# lane the conversion grew past 3.3 GB in 35 s in that pass, where the
# two-lane build converts in 3 s and 53 MB.
[[ $top == tb_disp ]] && options+=(-fno-expand)
# Small files at -O1, because the default -Os build of the whole block took
# well over half an hour.
make_flags=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
key=$(printf '%s\n' "${options[@]}" "${make_flags[@]}" "${build_args[@]}" | sha1sum | cut -c1-16)
model="$root/build/verilator/$key"
mkdir -p "$model"

sources() {
  local depends="$model/obj/V${top}__ver.d"
  [[ -f $depends ]] || return 1
  { sed 's/^[^:]*: //' "$depends" | tr ' ' '\n' | grep -v -e '^$' -e "^$model/"
    ls "$root"/dv/model/*.[ch]; } | sort -u
}

stamp() {
  sources | xargs cat | sha1sum
}

# The testbench's test process inlines every task into one coroutine of
# several megabytes, which gcc takes over half an hour to compile at -O1. Any
# file over 4 MB is compiled at -O0 without the precompiled header instead.
build() {
  local obj="$model/obj" prefix="V$top" big
  verilator "${options[@]}" --Mdir "$obj" "${build_args[@]}" || return 1
  cp "$obj/${prefix}__pch.h" "$obj/${prefix}__pch.h.fast"
  for big in $(find "$obj" -name "${prefix}*.cpp" ! -name '*__Slow*' -size +4M -printf '%f\n'); do
    echo "${big%.cpp}.o: private override OPT_FAST = -O0"
  done >"$obj/large.mk"
  make -C "$obj" -f "$prefix.mk" -f large.mk -j "$jobs" "${make_flags[@]}"
}

(
  flock 9
  if [[ ! -x $model/obj/V$top || $(stamp) != $(cat "$model/stamp" 2>/dev/null) ]]; then
    printf '%s\n' "${build_args[@]}" >"$model/args"
    rm -rf "$model/obj" "$model/stamp"
    touch "$model/started"
    if ! build >"$model/build.log" 2>&1; then
      echo "verilator_test: build failed, see $model/build.log" >&2
      grep -m 10 -E '%Error|error:' "$model/build.log" >&2
      exit 1
    fi

    # A source changed while the model was built leaves it stale, so the
    # next test builds it again
    if [[ -z $(sources | xargs find 2>/dev/null -newer "$model/started") ]]; then
      stamp >"$model/stamp"
    else
      echo "verilator_test: a source changed during the build, the model is stale" >&2
    fi
  fi
) 9>"$model/lock" || exit 1

# A build alone, for a model that must be made under the synthesis lock
[[ -n ${VERILATOR_BUILD_ONLY:-} ]] && exit 0

# ============================================================================
# Run
# ============================================================================
echo "model $model"
exec "$model/obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+coverage.dat "${run_args[@]}"
