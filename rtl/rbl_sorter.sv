// =============================================================================
// rbl_sorter.sv : streaming sorter of the least reliable positions
// =============================================================================

module rbl_sorter
  import rbl_types_pkg::*;
#(
  parameter int NSYM = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic i_clear,
  input logic i_offer,
  input rel_t i_rel,
  input e_t   i_e,
  input lrb_t i_lrb,

  output logic        o_full,
  output rbar_entry_t o_rbar[NSYM]
);

  // ---------------------------------------------------------------------------
  // Rank registers
  // ---------------------------------------------------------------------------
  logic        [NSYM-1:0] used_r;
  logic        [NSYM-1:0] used_nxt;
  rel_t                   rel_r      [NSYM];
  rel_t                   rel_nxt    [NSYM];
  rbar_entry_t            entry_r    [NSYM];
  rbar_entry_t            entry_nxt  [NSYM];
  rel_t                   rel_above  [NSYM];
  rbar_entry_t            entry_above[NSYM];
  rbar_entry_t            offered;
  logic        [NSYM-1:0] ahead;
  logic        [NSYM-1:0] shift;

  assign offered = '{e: i_e, lrb: i_lrb};

  // Offers arrive in transmission order, so an equal reliability never moves
  // the new position ahead of a held one. A strict compare is the tie rule.
  always_comb begin
    for (int rank = 0; rank < NSYM; rank++) begin
      ahead[rank] = !used_r[rank] || (i_rel < rel_r[rank]);
    end
  end

  // Insert with shift
  assign shift = {ahead[NSYM-2:0], 1'b0};

  always_comb begin
    rel_above[0]   = i_rel;
    entry_above[0] = offered;
    for (int rank = 1; rank < NSYM; rank++) begin
      rel_above[rank]   = rel_r[rank-1];
      entry_above[rank] = entry_r[rank-1];
    end
  end

  always_comb begin
    used_nxt = used_r;
    for (int rank = 0; rank < NSYM; rank++) begin
      rel_nxt[rank]   = rel_r[rank];
      entry_nxt[rank] = entry_r[rank];
    end

    if (i_clear) begin
      used_nxt = '0;
    end else if (i_offer) begin
      used_nxt = {used_r[NSYM-2:0], 1'b1};
      for (int rank = 0; rank < NSYM; rank++) begin
        if (shift[rank]) begin
          rel_nxt[rank]   = rel_above[rank];
          entry_nxt[rank] = entry_above[rank];
        end else if (ahead[rank]) begin
          rel_nxt[rank]   = i_rel;
          entry_nxt[rank] = offered;
        end
      end
    end
  end

  // Occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  // Entries, qualified by used_r
  always_ff @(posedge i_clk) begin
    for (int rank = 0; rank < NSYM; rank++) begin
      rel_r[rank]   <= rel_nxt[rank];
      entry_r[rank] <= entry_nxt[rank];
    end
  end

  assign o_full = used_r[NSYM-1];
  assign o_rbar = entry_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_used_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (used_r & (used_r + 1'b1)) == '0);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_offer));

  for (genvar rank = 0; rank + 1 < NSYM; rank++) begin : g_order_check
    a_key_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r[rank+1] |-> rel_r[rank] < rel_r[rank+1]
        || (rel_r[rank] == rel_r[rank+1] && entry_r[rank].e > entry_r[rank+1].e));
  end
`endif

endmodule
