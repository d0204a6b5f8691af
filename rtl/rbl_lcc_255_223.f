-F rbl_core.f
rbl_lcc_255_223.sv
