# 96 MHz, one clock
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set output_ports [all_outputs]

proc set_port_budget { ports share } {
  global clk_period
  set inputs {}
  set outputs {}
  foreach port $ports {
    if { [get_property $port direction] eq "input" } {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  set delay [expr {$clk_period * (100 - $share) / 100.0}]
  if { [llength $inputs] } { set_input_delay -clock clk -max $delay $inputs }
  if { [llength $outputs] } { set_output_delay -clock clk -max $delay $outputs }
}

# REGISTERED BOUNDARIES
# The sender drives from its registers with little logic behind them, so the receiver gets
# the rest of the period.
set_input_delay -clock clk -max [expr {$clk_period * 0.30}] $input_ports
set_output_delay -clock clk -max [expr {$clk_period * 0.70}] $output_ports
set_input_delay -clock clk -min 0.2 $input_ports
set_output_delay -clock clk -min 0.2 $output_ports

# TOP-LEVEL PORTS
# Ports of pc_switch end in _i or _o and are registered at both ends.
set_port_budget [concat [get_ports -quiet *_i] [get_ports -quiet *_o]] 67

# MONITOR PORTS
# The observation ports feed only the testbench monitors and are not connected in the switch,
# so the unit may use the whole period to reach them.
set_port_budget [get_ports -quiet obs.*] 100

# RESET
# Every unit registers rst_n before any logic, so it is a top-level port. The cell buffer
# takes the registered reset of its queue unit and keeps the registered budget.
if { ![string match pc_cbuf* $::env(DESIGN_NAME)] } {
  set_port_budget [get_ports rst_n] 67
}

# SAME-CYCLE PORTS
# The flow runs a copy of this file from its results, so the list is found through DESIGN_DIR
# where the flow sets it.
if { [info exists ::env(DESIGN_DIR)] } {
  set syn_dir $::env(DESIGN_DIR)
} else {
  set syn_dir [file dirname [info script]]
}
source [file join $syn_dir same_cycle.tcl]

set unit $::env(DESIGN_NAME)
foreach { owner pattern share } $same_cycle_ports {
  if { $owner ne $unit } { continue }
  set ports [get_ports -quiet $pattern]
  if { [llength $ports] == 0 } {
    error "same-cycle pattern $pattern matches no port of $unit"
  }
  set_port_budget $ports $share
}

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.02 $output_ports
