// =============================================================================
// rbl_word_buf.sv : word-slot RAMs and their port multiplexers
// =============================================================================

module rbl_word_buf
  import rbl_gf_pkg::*;
  import rbl_types_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input slot_t i_ingest_slot,
  input logic  i_ingest_we,
  input e_t    i_ingest_addr,
  input gf_t   i_ingest_wdata,

  input slot_t i_reenc_slot,
  input logic  i_reenc_we,
  input e_t    i_reenc_addr,
  input gf_t   i_reenc_wdata,

  input  slot_t              i_recover_slot,
  input  logic               i_recover_re,
  input  e_t                 i_recover_addr,
  output logic  [2*GF_W-1:0] o_recover_rdata
);

  localparam int WORD_W = 2 * GF_W;

  localparam logic [WORD_W-1:0] MASK_R = 16'h00FF;
  localparam logic [WORD_W-1:0] MASK_EHAT = 16'hFF00;

  // ---------------------------------------------------------------------------
  // Port multiplexers
  // ---------------------------------------------------------------------------
  logic [SLOT_COUNT-1:0] ram_en;
  logic [SLOT_COUNT-1:0] ram_we;
  e_t                    ram_addr    [SLOT_COUNT];
  logic [    WORD_W-1:0] ram_wdata   [SLOT_COUNT];
  logic [    WORD_W-1:0] ram_wmask   [SLOT_COUNT];
  logic [    WORD_W-1:0] ram_rdata   [SLOT_COUNT];

  logic [SLOT_COUNT-1:0] ingest_hit;
  logic [SLOT_COUNT-1:0] reenc_hit;
  logic [SLOT_COUNT-1:0] recover_hit;

  // Only one stage addresses a slot in any cycle. The priority below is
  // never exercised.
  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      ingest_hit[slot]  = i_ingest_we && (i_ingest_slot == slot_t'(slot));
      reenc_hit[slot]   = i_reenc_we && (i_reenc_slot == slot_t'(slot));
      recover_hit[slot] = i_recover_re && (i_recover_slot == slot_t'(slot));

      ram_en[slot]      = ingest_hit[slot] || reenc_hit[slot] || recover_hit[slot];
      ram_we[slot]      = ingest_hit[slot] || reenc_hit[slot];
      ram_addr[slot]    = i_recover_addr;
      ram_wdata[slot]   = {i_reenc_wdata, i_ingest_wdata};
      ram_wmask[slot]   = '0;
      if (ingest_hit[slot]) begin
        ram_addr[slot]  = i_ingest_addr;
        ram_wmask[slot] = MASK_R;
      end else if (reenc_hit[slot]) begin
        ram_addr[slot]  = i_reenc_addr;
        ram_wmask[slot] = MASK_EHAT;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot RAMs
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_slot
    rbl_ram_sp #(
      .ADDR_W(E_W),
      .DATA_W(WORD_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en[slot]),
      .i_we   (ram_we[slot]),
      .i_addr (ram_addr[slot]),
      .i_wdata(ram_wdata[slot]),
      .i_wmask(ram_wmask[slot]),
      .o_rdata(ram_rdata[slot])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  slot_t read_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= '0;
    end else if (i_recover_re) begin
      read_slot_r <= i_recover_slot;
    end
  end

  assign o_recover_rdata = ram_rdata[read_slot_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [2:0] slot_owners   [SLOT_COUNT];
  logic [2:0] stage_enables;

  assign stage_enables = {i_ingest_we, i_reenc_we, i_recover_re};

  for (genvar slot = 0; slot < SLOT_COUNT; slot++) begin : g_check
    assign slot_owners[slot] = {ingest_hit[slot], reenc_hit[slot], recover_hit[slot]};

    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_owners[slot]));
  end

  a_enables_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(stage_enables));
`endif

endmodule
