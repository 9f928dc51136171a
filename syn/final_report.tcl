# Sign-off figures by corner
# The flow's own reports give the worst slack over both corners together, and only in its log the
# area and utilization, so this hook writes every figure that the layout report reads into one file.
set sign_off [file join $::env(REPORTS_DIR) 6_sign_off.rpt]
set channel [open $sign_off w]

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} continue
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $channel "unrouted_nets $unrouted"

# AREA
# Hold repair names each buffer it inserts hold<N>, and later steps keep that name.
set cells 0
set hold_buffers 0
set cell_area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} continue
  incr cells
  if {[regexp {^hold[0-9]+$} [$inst getName]]} { incr hold_buffers }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $channel "cells $cells"
puts $channel "hold_buffers $hold_buffers"
puts $channel [format "cell_area_um2 %.1f" [expr {$cell_area / $dbu / $dbu}]]
puts $channel [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# SLACK BY CORNER
# The search returns seconds, and the report gives the library's unit (ps).
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {kind min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    puts $channel [format "%s_slack_%s %.1f" $kind $corner $slack]
  }
}
close $channel

# WORST PATHS AT THE SLOW CORNER
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -format end -digits 1 > [file join $::env(REPORTS_DIR) 6_worst_setup_wc.rpt]
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> [file join $::env(REPORTS_DIR) 6_worst_setup_wc.rpt]
