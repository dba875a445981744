#!/usr/bin/env bash
# ============================================================================
# pnr_equiv.sh : Prove a routed netlist equal to the RTL
# ============================================================================
#
# Usage: tools/pnr_equiv.sh TOP LIST NETLIST STAGES DIR
#
# The reference is written from the build list LIST with TOP as top and the
# macros as black boxes. eqcheck compares NETLIST with it in mode replace,
# guided by the synthesis stages in STAGES, with the macros taken from their
# Liberty files. Only its exit 0 passes, so a difference, no answer or a
# refused input fails.

set -uo pipefail
top=${1:?top module}
list=$(realpath "${2:?build list}")
netlist=$(realpath "${3:?routed netlist}")
stages=$(realpath "${4:?stage folder}")
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM"
cells=(AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)

# eqcheck refuses inputs in its own folder and paths through links
dir=$(realpath -m "${5:?work folder}")
rm -rf "$dir"
mkdir -p "$dir/in/lib"
for file in "$netlist" "$stages"; do
  [[ -e $file ]] || { echo "EQUIV $top: missing $file"; exit 2; }
done

# ============================================================================
# Reference, netlist and libraries
# ============================================================================
boxes=()
macros=()
job_libs=()
for cell in "${cells[@]}"; do
  plain="$dir/in/lib/${cell%.gz}"
  if [[ $cell == *.gz ]]; then zcat "$lib_dir/asap7sc7p5t_$cell" >"$plain"; else cp "$lib_dir/asap7sc7p5t_$cell" "$plain"; fi
  job_libs+=("'in/lib/${cell%.gz}'")
done

# The stage netlists instantiate the macros and do not define them, and the
# boxes file of the reference is not read for them, so the stages are read
# only when the macros come from their Liberty files. The boxes file then
# stays out of the job, because a module of it would shadow the library cell.
for model in "$root"/rtl/macros/*.sv; do
  name=$(basename "$model" .sv)
  boxes+=(--blackbox "$name")
  macros+=("$model")
  [[ -f $lib_dir/$name.lib ]] || { echo "EQUIV $top: missing $lib_dir/$name.lib"; exit 2; }
  cp "$lib_dir/$name.lib" "$dir/in/lib/$name.lib"
  job_libs+=("'in/lib/$name.lib'")
done
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"

if ! gatesyn ref --top "$top" "${boxes[@]}" -o "$dir/in/ref.v" --findings "$dir/findings.txt" \
  -F "$list" "${macros[@]}" >"$dir/ref.log" 2>&1; then
  echo "EQUIV $top: reference failed, see $dir/ref.log"
  exit 2
fi

# ============================================================================
# Check
# ============================================================================
# Mode replace leaves the registers free, because the reference names them
# by their output nets and the netlist by their cells, so no name pairs them.
# An x of the reference (a read past the end of an array, an undriven net, a
# case without a match) must be proved free. Such findings are printed and
# kept in x_findings.txt. Only when every one of them is listed for this top
# under the equivalence exceptions of the layout run record does the job take
# golden_x dont_care.
record="$root/tools/layout_runs.rst"
[[ -f $record ]] || { echo "EQUIV $top: missing $record"; exit 2; }
grep -E '^(x|undriven|full_case|parallel_case)\b' "$dir/findings.txt" >"$dir/x_findings.txt"

# Exceptions are list-table rows of top, ``finding`` and reason
awk '/^[0-9]+ Equivalence exceptions$/ { on = 1; next }
  on && /^[0-9]+ / { on = 0 }
  on && /^   \* - / { top = substr($0, 8); row = 1; next }
  on && row == 1 && /^     - ``/ { gsub(/^     - ``|``$/, ""); print top "\t" $0; row = 0 }' \
  "$record" >"$dir/exceptions.txt"

golden_x=free
unlisted=0
while IFS= read -r finding; do
  if grep -qxF "$top"$'\t'"$finding" "$dir/exceptions.txt"; then
    echo "EQUIV $top: finding '$finding', listed as an exception"
  else
    echo "EQUIV $top: finding '$finding'"
    unlisted=$((unlisted + 1))
  fi
done <"$dir/x_findings.txt"
if [[ -s $dir/x_findings.txt && $unlisted == 0 ]]; then
  golden_x=dont_care
fi
echo "EQUIV $top: $(wc -l <"$dir/x_findings.txt") x findings, $unlisted not listed, golden_x $golden_x"

# Every unit resets synchronously and is used only after a reset, so the
# routed netlist is compared from a reset held for one tick. Without it the
# check of the lane with its decode pipeline found no relation between the
# registers and gave no answer.
cat >"$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v']
  - ['in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(
  IFS=,
  echo "${job_libs[*]}"
)]
mode: replace
reset: {rst_n: 0}
reset_cycles: 1
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: ${EQUIV_WALL_S:-3600}
threads: ${EQUIV_THREADS:-4}
JOB

(cd "$dir" && eqcheck --config job.yaml >run.log 2>&1)
rc=$?
verdict=$(grep -m 1 'Verdict' "$dir/run.log" | sed 's/.*Verdict: //' | cut -c1-160)
# The report tells whether the stages served or were left out, and why
hints=$(grep -o '"hints":"[^"]*"' "$dir/report.json" 2>/dev/null | sed 's/.*With them: //; s/"$//' | cut -c1-160)
echo "EQUIV $top: stages: ${hints:-not reported}"
# pnr/report.py reads the verdict from verdict.txt
case $rc in
  0) echo "EQUIV $top: equivalent ($verdict)"; echo "equal" >"$dir/verdict.txt" ;;
  1) echo "EQUIV $top: NOT EQUIVALENT, see $dir/run.log"; echo "not equal" >"$dir/verdict.txt" ;;
  *) echo "EQUIV $top: no answer (exit $rc), see $dir/run.log"; echo "no answer" >"$dir/verdict.txt" ;;
esac
exit "$rc"
