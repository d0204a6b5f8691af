# =============================================================================
# repair_limits.tcl : resizer buffer cap lifted before CTS and routing
# =============================================================================

# The resizer caps its buffers at a share of the unit's cells. The word
# buffer is a few hundred cells in front of four SRAM macros, whose pins need
# more hold buffers than that share. The cap is lifted for every unit alike.
rename repair_timing_helper rbl_repair_timing_helper

proc repair_timing_helper { args } {
  rbl_repair_timing_helper {*}$args -max_buffer_percent 100
}
