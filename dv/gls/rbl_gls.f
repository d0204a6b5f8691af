rbl_gls_source.sv
rbl_gls_sink.sv
rbl_gls_apb.sv
rbl_gls_tb.sv
