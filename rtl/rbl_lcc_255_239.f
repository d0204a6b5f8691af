-F rbl_core.f
rbl_lcc_255_239.sv
