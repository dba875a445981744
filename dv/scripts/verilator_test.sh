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
# wait on its lock. The model starts from random values, seeded by SEED.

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
# The model is rebuilt when any source named by the lists changes, because
# the hash covers the file contents, not only the command.
# Large models are split into small files and compiled at -O1, because the
# default -Os build of the whole block takes well over half an hour.
options=(--binary --timing --assert --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN --output-split 20000
  --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
  --top-module "$top")
sources=$(cd "$root" && git ls-files -z rtl dv | xargs -0 cat | sha1sum | cut -c1-12)
key=$(printf '%s\n' "${options[@]}" "${build_args[@]}" "$sources" | sha1sum | cut -c1-16)
model="$root/build/verilator/$key"
mkdir -p "$model"

(
  flock 9
  if [[ ! -x $model/obj/V$top ]]; then
    printf '%s\n' "${build_args[@]}" >"$model/args"
    if ! verilator "${options[@]}" --Mdir "$model/obj" -j "$jobs" \
      "${build_args[@]}" >"$model/build.log" 2>&1; then
      echo "verilator_test: build failed, see $model/build.log" >&2
      grep -m 10 '%Error' "$model/build.log" >&2
      exit 1
    fi
  fi
) 9>"$model/lock" || exit 1

# ============================================================================
# Run
# ============================================================================
echo "model $model"
exec "$model/obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "${run_args[@]}"
