#!/usr/bin/env bash
# ============================================================================
# mutant_equiv.sh : Prove a mutant equal to the design after reset
# ============================================================================
#
# Usage: tools/mutant_equiv.sh ID TOP
#
# The row ID of dv/mutants/mutants.tsv is applied to a copy of rtl/ under
# build/equiv/ID. The reference is written from the unchanged default build
# and the mutant copy is synthesized, both with TOP as top and the macros as
# black boxes. eqcheck then compares them in mode reset with free registers,
# from one reset cycle on. Only its exit 0 counts as equivalent.

set -uo pipefail
id=${1:?mutant ID}
top=${2:?top module}
root=$(cd "$(dirname "$0")/.." && pwd)
table="$root/dv/mutants/mutants.tsv"
lib_dir="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM"
cells=(AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "EQUIV $id: no such row" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

# eqcheck refuses inputs in its own folder and paths through links
dir=$(realpath -m "$root/build/equiv/$id")
rm -rf "$dir"
mkdir -p "$dir/in/lib" "$dir/mutant"
(cd "$root" && git ls-files -z rtl | xargs -0 cp --parents -t "$dir/mutant")

# ============================================================================
# Mutant copy
# ============================================================================
# A moved line is found again by its text within MUTANT_WINDOW lines only
window=${MUTANT_WINDOW:-150}
if [[ $(sed -n "${line}p" "$dir/mutant/$file" 2>/dev/null) != "$old" ]]; then
  line=$(OLD="$old" awk -v low=$((line - window)) -v high=$((line + window)) \
    'FNR >= low && FNR <= high && $0 == ENVIRON["OLD"] { print FNR }' "$dir/mutant/$file" 2>/dev/null)
  [[ $(wc -w <<<"$line") == 1 ]] || { echo "EQUIV $id $file: line is gone"; exit 1; }
fi
NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' \
  "$dir/mutant/$file"

# ============================================================================
# Reference, netlist and libraries
# ============================================================================
boxes=()
box_libs=()
macros=()
for model in "$root"/rtl/macros/*.sv; do
  name=$(basename "$model" .sv)
  boxes+=(--blackbox "$name")
  box_libs+=(--lib "$lib_dir/$name.lib")
  macros+=("$model")
done
cell_libs=()
job_libs=()
for cell in "${cells[@]}"; do
  cell_libs+=(--lib "$lib_dir/asap7sc7p5t_$cell")
  plain="$dir/in/lib/${cell%.gz}"
  if [[ $cell == *.gz ]]; then zcat "$lib_dir/asap7sc7p5t_$cell" >"$plain"; else cp "$lib_dir/asap7sc7p5t_$cell" "$plain"; fi
  job_libs+=("'in/lib/${cell%.gz}'")
done

if ! gatesyn ref --top "$top" "${boxes[@]}" -o "$dir/in/ref.v" -F "$root/rtl/tg_default.f" \
  "${macros[@]}" >"$dir/ref.log" 2>&1; then
  echo "EQUIV $id $top: reference failed, see $dir/ref.log"
  exit 1
fi
if ! gatesyn --top "$top" "${cell_libs[@]}" "${box_libs[@]}" --same-polarity --threads 2 \
  --stages "$dir/in/stages" -o "$dir/in/net.v" -F "$dir/mutant/rtl/tg_default.f" \
  >"$dir/synth.log" 2>&1; then
  echo "EQUIV $id $top: synthesis failed, see $dir/synth.log"
  exit 1
fi

# ============================================================================
# Check
# ============================================================================
# The macros are compared at their pins through the box file, so their own
# Liberty files stay out of the job.
cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(
  IFS=,
  echo "${job_libs[*]}"
)]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: 3600
threads: 2
EOF

(cd "$dir" && eqcheck --config job.yaml >run.log 2>&1)
rc=$?
verdict=$(grep -m 1 'Verdict' "$dir/run.log" | sed 's/.*Verdict: //' | cut -c1-160)
case $rc in
  0) echo "EQUIV $id $top: equivalent after reset ($verdict)" ;;
  1) echo "EQUIV $id $top: NOT EQUIVALENT, see $dir/run.log" ;;
  *) echo "EQUIV $id $top: no answer (exit $rc), see $dir/run.log" ;;
esac
exit "$rc"
