// =============================================================================
// rtl/verilator_waivers.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Field polynomial bit 8 is implied by the reduction, so the multiply
// functions read only the low byte of it
lint_off -rule UNUSEDSIGNAL -file "*/rbl_gf_pkg.sv" -match "*'poly'*"
