#!/usr/bin/env bash
# Synthesizes the design, or one unit of it, for the ASAP7 slow corner and reports timing and area by unit.
# Usage: tools/synth.sh OUT_DIR [ENDPOINTS_PER_UNIT]   (SYNTH_THREADS: threads, all cores by default;
#        SYNTH_STAGES=1 also writes OUT_DIR/stages for the equivalence checker;
#        SYNTH_TOP: the module to build as top, ez_cabac_top by default, netlist OUT_DIR/SYNTH_TOP.v)
set -euo pipefail
out=${1:-build/synth}
count=${2:-8}
top=${SYNTH_TOP:-ez_cabac_top}
mkdir -p "$out"
source "$(dirname "$0")/design_inputs.sh"

# Hierarchy is kept only to name cells by unit, and logic is still optimized across it.
cat >"$out/synth.tcl" <<'EOF'
lassign $argv out count threads libs sources stages top
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs
set_thread_count $threads
read_rtl -top $top -include rtl $sources
set_keep_hierarchy -all -across
set_design_rules -same_polarity
read_sdc syn/constraints.sdc
# Build for the clock less its 10% margin, 1,875 ps, since a build for 2,083 ps stops where that
# clock is met and leaves the margin to chance. The reports below still time against 2,083 ps.
set margin_period 1875
if {$stages} {
  synthesize -period $margin_period -stages $out/stages
} else {
  synthesize -period $margin_period
}

proc unit_of {name} {
  set parts [split $name ./]
  expr {[llength $parts] > 1 ? [lindex $parts 0] : "top"}
}

# AREA BY UNIT
set area [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  if {![dict exists $area $unit]} { dict set area $unit 0.0 }
  dict set area $unit [expr {[dict get $area $unit] + [get_property $cell area]}]
}

# ENDPOINTS BY UNIT
# These slacks are taken before wide nets are buffered, so a path through a large fan-out reads
# later here than in the layout estimate of the FLOW-040 note.
set pins [concat [all_registers -data_pins] [all_outputs]]
foreach cell [get_cells * -filter "is_memory==true"] {
  set pins [concat $pins [get_pins -of_objects $cell -filter "direction==input"]]
}
set ends [dict create]
foreach pin $pins {
  set slack [get_property $pin slack_max]
  if {$slack < 1e29} { dict lappend ends [unit_of [get_full_name $pin]] [list $slack $pin] }
}

set report [open $out/units.txt w]
puts $report [format "%-14s %10s %10s  %s" unit area slack endpoint]
foreach unit [lsort [dict keys $area]] {
  puts $report [format "%-14s %10.1f" $unit [dict get $area $unit]]
  if {![dict exists $ends $unit]} continue
  set sorted [lsort -real -index 0 [dict get $ends $unit]]
  foreach end [lrange $sorted 0 [expr {$count - 1}]] {
    puts $report [format "%-14s %10s %10.1f  %s" "" "" [lindex $end 0] [get_full_name [lindex $end 1]]]
  }
  report_checks -to [lindex $sorted 0 1] -digits 1 >> $out/unit_paths.txt
}
close $report

report_results > $out/results.txt
report_estimate > $out/estimate.txt
report_cell_usage > $out/stat.txt
write_netlist -flat -paths $out/$top.v
EOF

rm -f "$out/unit_paths.txt"
gatesyn "$out/synth.tcl" "$out" "$count" "${SYNTH_THREADS:-$(nproc)}" "${libs[*]}" "$sources" "${SYNTH_STAGES:-0}" "$top" 2>&1 | tee "$out/synth.log"
