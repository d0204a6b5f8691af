# =============================================================================
# pnr_sta.tcl : routing state and slack per corner of one layout
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Same parasitics as the final report, so the worst of both corners matches
# the flow's own figure.
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

puts "rbl_routed [design_is_routed -verbose]"
foreach scene $::env(CORNERS) {
  puts "rbl_setup_$scene [format %.6f [worst_slack -max -scene $scene]]"
  puts "rbl_hold_$scene [format %.6f [worst_slack -min -scene $scene]]"
}
