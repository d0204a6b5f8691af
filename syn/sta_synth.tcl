# =============================================================================
# sta_synth.tcl : setup slack of the synthesized netlist
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are unbuffered before placement, so reset paths into registers are
# not timed here. Reset to the gated ready and valid outputs stays timed.
set_false_path -from [get_ports i_rst_n] -to [all_registers]

puts "rbl_cells [llength [get_cells -hierarchical *]]"
foreach scene $::env(CORNERS) {
  puts "rbl_wns_$scene"
  report_checks -path_delay max -scenes $scene -format slack_only -digits 3
}
report_checks -path_delay max -scenes slow -format end -group_path_count 10 -digits 3
report_checks -path_delay max -scenes slow -digits 3
