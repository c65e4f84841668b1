# Worst slacks of the routed block at each corner, from the extracted parasitics, and the
# signal nets that the router left without wires.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $::env(REPORTS_DIR)/layout_summary.txt w]

# SLACK PER CORNER
puts $out [format "%-6s %10s %10s %10s %10s" corner setup_wns setup_tns hold_wns hold_tns]
foreach corner $::env(CORNERS) {
  puts $out [format "%-6s %10.3f %10.3f %10.3f %10.3f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ni { SIGNAL CLOCK } } { continue }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } { continue }
  if { [$net getWire] eq "NULL" } { incr unrouted }
}
puts $out "unrouted_nets $unrouted"
close $out
