# =============================================================================
# repair_limits.tcl : resizer buffer cap for small units before SRAM macros
# =============================================================================

# The resizer caps its buffers at a share of the unit's cells. The word
# buffer is a few hundred cells in front of four SRAM macros, whose pins need
# more hold buffers than that share, so the cap is lifted.
rename repair_timing_helper rbl_repair_timing_helper

proc repair_timing_helper { args } {
  rbl_repair_timing_helper {*}$args -max_buffer_percent 100
}
