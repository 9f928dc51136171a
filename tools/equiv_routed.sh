#!/usr/bin/env bash
# Proves the routed netlist of make pnr equal to the RTL, with the SRAM macros compared at their pins.
# Usage: tools/equiv_routed.sh PNR_DIR [--top MODULE] [--blackbox MODULE]... [STEP...]
#   PNR_DIR holds synth/MODULE.v, synth/stages and flow/ of make pnr. MODULE is ez_cabac_top by
#   default, or a unit's module where PNR_DIR holds that unit alone. Each --blackbox module is left
#   out of the reference and stays a box in the netlist, so that only the logic around it is proved.
#   synth:  the RTL against the synthesized netlist, guided by the synthesis stages
#   routed: the synthesized netlist against the routed one, register by register
# Both steps run by default, and the routed netlist equals the RTL only if both pass.
# EQUIV_THREADS and EQUIV_WALL_S set each step's budget.
set -uo pipefail
pnr=$(realpath "$1")
shift
top=ez_cabac_top
box_args=()
steps=""
while [ $# -gt 0 ]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --blackbox) box_args+=(--blackbox "$2"); shift 2 ;;
    *) steps="$steps $1"; shift ;;
  esac
done
steps=${steps:-synth routed}
synthesized=$pnr/synth/$top.v
routed=$(ls "$pnr"/flow/results/asap7/*/base/6_final.v 2>/dev/null | head -n 1)
routed=${routed:-$pnr/flow/results/asap7/ez_cabac/base/6_final.v}
stages=$pnr/synth/stages

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cells=()
for family in AO INVBUF OA SEQ SIMPLE; do
  cells+=("$(ls "$lib_dir"/asap7sc7p5t_${family}_RVT_SS_nldm_*.lib* | head -n 1)")
done
macros=()
for macro in $(grep -v '^\s*#' dv/macros/macros.f); do
  macros+=("$lib_dir/$(basename "$macro" .v).lib")
done
quoted_libs=$(printf "'%s', " "${cells[@]}" "${macros[@]}")

# Only exit 0 is a proof: 1 is a difference, 2 no answer within the budget, above that a refusal.
prove() {
  local name=$1 work=$2
  (cd "$work" && eqcheck --config job.yaml >run.log 2>&1)
  local status=$?
  tail -n 3 "$work/run.log"
  if [ $status = 0 ]; then
    echo "PASS equivalence, $name (log $work/run.log)"
    return 0
  fi
  echo "FAIL equivalence, $name: exit $status (log $work/run.log)"
  return 1
}

# The checker refuses inputs in its own folder, so they lie one folder below it.
step_synth() {
  local work=$pnr/equiv/synth
  for input in "$synthesized" "$stages/hints.lec"; do
    [ -f "$input" ] || { echo "FAIL equivalence: no $input"; return 1; }
  done
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$synthesized" "$work/in/net.v"
  cp -r "$stages" "$work/in/stages"
  gatesyn ref --top "$top" $(printf -- '--lib %s ' "${macros[@]}") "${box_args[@]}" -o "$work/in/ref.v" \
    --findings "$work/in/findings.txt" -f rtl/ez_cabac_top.f >"$work/ref.log" 2>&1 ||
    { echo "FAIL equivalence: no reference (log $work/ref.log)"; return 1; }

  # An x of the RTL (a read past the end of an array) may take any value in the netlist.
  local golden_x=free
  local unknowns
  unknowns=$(grep -c -E '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt")
  if [ "$unknowns" -gt 0 ]; then
    golden_x=dont_care
    echo "equivalence: golden_x dont_care, for $unknowns findings of unknown values in the RTL"
  fi

  cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: 'report.json'
JOB
  prove "RTL against the synthesized netlist of $top" "$work"
}

# Layout buffers, sizes and swaps pins but keeps every register, so they are paired one to one.
step_routed() {
  local work=$pnr/equiv/routed
  for input in "$synthesized" "$routed"; do
    [ -f "$input" ] || { echo "FAIL equivalence: no $input"; return 1; }
  done
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$synthesized" "$work/in/synth.v"
  cp "$routed" "$work/in/routed.v"
  cat >"$work/job.yaml" <<JOB
input_paths: ['in/synth.v', 'in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
registers: paired
clock: ['clk']
threads: ${EQUIV_THREADS:-4}
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: 'report.json'
JOB
  prove "synthesized against routed netlist of $top" "$work"
}

status=0
for step in $steps; do
  case $step in
    synth) step_synth || status=1 ;;
    routed) step_routed || status=1 ;;
    *) echo "unknown step $step" >&2; status=2 ;;
  esac
done
exit $status
