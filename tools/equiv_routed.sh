#!/usr/bin/env bash
# Proves the routed netlist of make pnr equal to the RTL, with the SRAM macros compared at their pins.
# Usage: tools/equiv_routed.sh PNR_DIR [NETLIST]   (PNR_DIR holds synth/ and flow/ of make pnr;
#        NETLIST defaults to the routed one, EQUIV_THREADS and EQUIV_WALL_S set the budget)
set -uo pipefail
pnr=$(realpath "$1")
netlist=$(realpath "${2:-$pnr/flow/results/asap7/ez_cabac/base/6_final.v}")
stages=$pnr/synth/stages
work=$pnr/equiv
for input in "$netlist" "$stages/hints.lec"; do
  [ -f "$input" ] || { echo "FAIL equivalence: no $input"; exit 1; }
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cells=()
for family in AO INVBUF OA SEQ SIMPLE; do
  cells+=("$(ls "$lib_dir"/asap7sc7p5t_${family}_RVT_SS_nldm_*.lib* | head -n 1)")
done
macros=()
for macro in $(grep -v '^\s*#' dv/macros/macros.f); do
  macros+=("$lib_dir/$(basename "$macro" .v).lib")
done

# INPUTS
# The checker refuses inputs in its own folder, so they lie one folder below it.
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"
gatesyn ref --top ez_cabac_top $(printf -- '--lib %s ' "${macros[@]}") -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f rtl/ez_cabac_top.f >"$work/ref.log" 2>&1 ||
  { echo "FAIL equivalence: no reference (log $work/ref.log)"; exit 1; }

# An x of the RTL (a read past the end of an array) may take any value in the netlist.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  golden_x=dont_care
  echo "equivalence: golden_x dont_care, for $(grep -c -E '^(x|undriven|full_case|parallel_case) ' \
    "$work/in/findings.txt") findings of unknown values in the RTL ($work/in/findings.txt)"
fi

quoted_libs=$(printf "'%s', " "${cells[@]}" "${macros[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'ez_cabac_top'
verilog_design2_top: 'ez_cabac_top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Only exit 0 is a proof: 1 is a difference, 2 no answer within the budget, above that a refusal.
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1)
status=$?
tail -n 5 "$work/run.log"
if [ $status = 0 ]; then
  echo "PASS equivalence of $(basename "$netlist") to the RTL (log $work/run.log)"
  exit 0
fi
echo "FAIL equivalence of $(basename "$netlist") to the RTL: exit $status (log $work/run.log)"
exit 1
