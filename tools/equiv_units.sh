#!/usr/bin/env bash
# Synthesizes each unit of ez_cabac_top as its own top and proves it equal to its RTL.
# Usage: tools/equiv_units.sh OUT_DIR [UNIT...]
#   UNIT is an instance of rtl/ez_cabac_top.v (u_dma) or glue, the top with every unit a black box.
#   All units and the glue by default. OUT_DIR/UNIT gets synth/ as make pnr writes it and equiv/.
# SYNTH_THREADS, EQUIV_THREADS (2 each by default) and EQUIV_WALL_S (1800) set the budgets.
set -uo pipefail
out=$(realpath -m "${1:-build/equiv}")
shift
mkdir -p "$out"
here=$(dirname "$(realpath "$0")")
threads=${SYNTH_THREADS:-2}
export EQUIV_THREADS=${EQUIV_THREADS:-2}
export EQUIV_WALL_S=${EQUIV_WALL_S:-1800}

source "$(dirname "$0")/design_inputs.sh"

# UNITS OF THE TOP
declare -A module_of
instances=()
while read -r module instance; do
  module_of[$instance]=$module
  instances+=("$instance")
done < <(sed -n -E 's/^\s*(ez_[a-z0-9_]+)\s+(u_[a-z0-9_]+)\s*\(.*$/\1 \2/p' rtl/ez_cabac_top.v)
[ ${#instances[@]} -gt 0 ] || { echo "FAIL equivalence: no units found in rtl/ez_cabac_top.v"; exit 1; }
boxes=$(printf '%s\n' "${module_of[@]}" | sort -u | tr '\n' ' ')
units=${*:-${instances[*]} glue}

# Same settings as synth.sh, without the kept hierarchy, with the stages for the checker.
cat >"$out/synth_unit.tcl" <<'EOF'
lassign $argv out top boxes threads libs sources
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
set_thread_count $threads
set box_args {}
foreach box $boxes { lappend box_args -blackbox $box }
read_rtl -top $top -include rtl {*}$box_args $sources
set_design_rules -same_polarity
read_sdc syn/constraints.sdc
synthesize -period 1875 -stages $out/stages
report_results > $out/results.txt
report_cell_usage > $out/stat.txt
write_netlist -flat $out/$top.v
EOF

summary=$out/summary.txt
printf "%-12s %-14s %8s %8s %8s  %s\n" unit module cells synth_s equiv_s result >"$summary"
status=0
for unit in $units; do
  if [ "$unit" = glue ]; then
    top=ez_cabac_top
    unit_boxes=$boxes
  elif [ -n "${module_of[$unit]:-}" ]; then
    top=${module_of[$unit]}
    unit_boxes=""
  else
    echo "FAIL equivalence: no unit $unit in rtl/ez_cabac_top.v"
    status=1
    continue
  fi
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir/synth"

  start=$(date +%s)
  gatesyn "$out/synth_unit.tcl" "$dir/synth" "$top" "$unit_boxes" "$threads" "${libs[*]}" "$sources" \
    >"$dir/synth/synth.log" 2>&1
  synth_status=$?
  middle=$(date +%s)
  cells=$(sed -n -E 's/^\s*[Cc]ells[^0-9]*([0-9,]+).*/\1/p' "$dir/synth/results.txt" 2>/dev/null | head -n 1)
  cells=${cells:-?}

  if [ $synth_status != 0 ]; then
    result="FAIL synthesis exit $synth_status"
  else
    box_args=()
    for box in $unit_boxes; do box_args+=(--blackbox "$box"); done
    "$here/equiv_routed.sh" "$dir" --top "$top" "${box_args[@]}" synth >"$dir/equiv.log" 2>&1
    equiv_status=$?
    tail -n 4 "$dir/equiv.log"
    if [ $equiv_status = 0 ]; then
      result=PASS
    else
      result="FAIL $(grep -o -m 1 'exit [0-9]*' "$dir/equiv.log" || echo "exit $equiv_status")"
    fi
  fi
  end=$(date +%s)
  case $result in PASS) ;; *) status=1 ;; esac
  printf "%-12s %-14s %8s %8s %8s  %s\n" "$unit" "$top" "$cells" $((middle - start)) $((end - middle)) \
    "$result" | tee -a "$summary"
done
cat "$summary"
exit $status
