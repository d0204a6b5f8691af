// =============================================================================
// rbl_types_pkg.sv : shared types, beat layouts and register map
// =============================================================================

package rbl_types_pkg;

  // Constants and types are aligned in columns by hand. The formatter does not
  // align package items, so it leaves the package as written.
  // verilog_format: off

  import rbl_gf_pkg::*;

  // ---------------------------------------------------------------------------
  // Code and word sizes
  // ---------------------------------------------------------------------------
  localparam int CODE_N      = 255;
  localparam int E_W         = 8;
  localparam int LLR_W       = 5;
  localparam int LLR_LANES   = 8;
  localparam int IN_DATA_W   = LLR_W * LLR_LANES;
  localparam int OUT_DATA_W  = 16;
  localparam int RAM_DATA_W  = 2 * GF_W;
  localparam int REL_W       = 4;
  localparam int REL_MAX     = 15;
  localparam int LRB_W       = 3;
  localparam int ETA_W       = 3;
  localparam int VEC_W       = 4;
  localparam int COUNT_W     = 8;
  localparam int NS_W        = 8;

  localparam int SLOT_COUNT     = 4;
  localparam int SLOT_W         = 2;
  localparam int OUT_SLOT_COUNT = 2;

  typedef logic [E_W-1:0]    e_t;
  typedef logic [REL_W-1:0]  rel_t;
  typedef logic [LRB_W-1:0]  lrb_t;
  typedef logic [ETA_W-1:0]  eta_t;
  typedef logic [VEC_W-1:0]  vec_t;
  typedef logic [NS_W-1:0]   ns_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  // One member of the unreliable set, held in rank order (rank 0 least reliable)
  typedef struct packed {
    e_t   e;
    lrb_t lrb;
  } rbar_entry_t;

  // ---------------------------------------------------------------------------
  // Status beat (output tdata[15:0] of the beat with tlast)
  // ---------------------------------------------------------------------------
  localparam int STATUS_SUCCESS_BIT  = 0;
  localparam int STATUS_FALLBACK_BIT = 1;
  localparam int STATUS_LEN_ERR_BIT  = 2;
  localparam int STATUS_SELECTED_BIT = 3;
  localparam int STATUS_VEC_LSB      = 4;
  localparam int STATUS_COUNT_LSB    = 8;

  typedef struct packed {
    count_t count;
    vec_t   vec_index;
    logic   selected;
    logic   len_err;
    logic   fallback;
    logic   success;
  } status_beat_t;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  localparam logic [APB_ADDR_W-1:0] REG_ETA           = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_NS            = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_SNAPSHOT      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD_CODE    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD_FIELD   = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_BASE    = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SHADOW_BASE   = 12'h040;

  localparam int COUNTER_COUNT = 6;
  localparam int CNT_FRAMES_IN   = 0;
  localparam int CNT_FRAMES_OUT  = 1;
  localparam int CNT_SUCCESSES   = 2;
  localparam int CNT_FALLBACKS   = 3;
  localparam int CNT_CORRECTED   = 4;
  localparam int CNT_LEN_ERRORS  = 5;

  // verilog_format: on

endpackage
