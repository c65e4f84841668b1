# Worst slacks of the routed block at each corner, from the extracted parasitics, the signal
# nets that the router left without wires, and the size of the block.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(REPORTS_DIR)/layout_summary.txt w]
set block [ord::get_db_block]

# SLACK PER CORNER
puts $out [format "%-6s %10s %10s %10s %10s" corner setup_wns setup_tns hold_wns hold_tns]
foreach corner $::env(CORNERS) {
  puts $out [format "%-6s %10.3f %10.3f %10.3f %10.3f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# UNROUTED NETS
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] ni { SIGNAL CLOCK } } { continue }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } { continue }
  if { [$net getWire] eq "NULL" } { incr unrouted }
}
puts $out "unrouted_nets $unrouted"

# CELLS AND AREA
# Fill, tap and end cells are left out of both, and the macros count in the utilization.
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if { [$master isBlock] } {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif { [$master getType] ni { CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST } } {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set core [$block getCoreArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "die_area_um2 %.0f" $die_area]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]
close $out
