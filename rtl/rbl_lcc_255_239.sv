// =============================================================================
// rbl_lcc_255_239.sv : RS(255,239) build of the decoder
// =============================================================================

module rbl_lcc_255_239
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
#(
  parameter int       FCR        = 0,
  parameter gf_poly_t FIELD_POLY = 9'h11D,
  parameter int       TAG_W      = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic                 i_s_axis_tvalid,
  output logic                 o_s_axis_tready,
  input  logic [IN_DATA_W-1:0] i_s_axis_tdata,
  input  logic [    TAG_W-1:0] i_s_axis_tuser,
  input  logic                 i_s_axis_tlast,

  output logic                  o_m_axis_tvalid,
  input  logic                  i_m_axis_tready,
  output logic [OUT_DATA_W-1:0] o_m_axis_tdata,
  output logic [     TAG_W-1:0] o_m_axis_tuser,
  output logic                  o_m_axis_tlast,

  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [APB_STRB_W-1:0] i_pstrb,
  input  logic [APB_PROT_W-1:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr
);

  rbl_lcc_top #(
    .NSYM        (16),
    .ETA_MAX     (3),
    .FCR         (FCR),
    .FIELD_POLY  (FIELD_POLY),
    .TAG_W       (TAG_W),
    .WORD_PERIOD (384),
    .ADMIT_PERIOD(360)
  ) u_top (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(o_s_axis_tready),
    .i_s_axis_tdata (i_s_axis_tdata),
    .i_s_axis_tuser (i_s_axis_tuser),
    .i_s_axis_tlast (i_s_axis_tlast),
    .o_m_axis_tvalid(o_m_axis_tvalid),
    .i_m_axis_tready(i_m_axis_tready),
    .o_m_axis_tdata (o_m_axis_tdata),
    .o_m_axis_tuser (o_m_axis_tuser),
    .o_m_axis_tlast (o_m_axis_tlast),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr)
  );

endmodule
