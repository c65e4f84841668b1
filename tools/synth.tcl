# gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR [PARAMETER=VALUE ..]

lassign $argv top file_list out_dir
set parameters [lrange $argv 3 end]
if { $out_dir eq "" } { error "usage: gatesyn tools/synth.tcl TOP FILE_LIST OUT_DIR \[NAME=VALUE ..\]" }
file mkdir $out_dir

proc env_or { name default } {
  if { [info exists ::env($name)] && $::env($name) ne "" } { return $::env($name) }
  return $default
}

set kit [env_or PDK_ROOT /opt/pdk]/ihp-sg13g2/libs.ref
set sdc [env_or SDC_FILE syn/pc_switch.sdc]
set_thread_count [env_or SYNTH_THREADS 2]

# LIBRARIES
# Slow corner only. The macros come last, since the first library sets the units.
set macros {}
foreach size { 256x8 256x16 256x32 512x8 512x16 512x32 } {
  lappend macros RM_IHPSG13_2P_${size}_c2_bm_bist
}
set libs [list $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib]
foreach macro $macros { lappend libs $kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib }
read_liberty -dont_use { sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2 } {*}$libs

set lefs [list $kit/sg13g2_stdcell/lef/sg13g2_tech.lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef]
foreach macro $macros { lappend lefs $kit/sg13g2_sram/lef/$macro.lef }
read_lef {*}$lefs

# NETLIST RULES
# Registers keep the polarity of the source, so that eqcheck can pair them.
set_design_rules -same_polarity -keep_tap_names
set_tie_cells -per_port -z_outputs -high { sg13g2_tiehi L_HI } -low { sg13g2_tielo L_LO }
set_port_buffer sg13g2_buf_1
set_reset_inputs rst_n

# SOURCES
set files {}
set list [open $file_list r]
foreach line [split [read $list] "\n"] {
  set line [string trim [regsub {//.*|#.*} $line ""]]
  if { $line ne "" } { lappend files $line }
}
close $list

set options [list -top $top -ignore_assertions]
foreach parameter $parameters { lappend options -parameter $parameter }
read_rtl {*}$options {*}$files

# CONSTRAINTS AND BUILD
# The unit constraints pick their same-cycle ports by the name of the design, as in the flow.
set ::env(DESIGN_NAME) $top
read_sdc $sdc
synthesize -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v
