// =============================================================================
// dmg_model_pkg.sv : bit-exact reference model of the codec
// =============================================================================

`ifndef DMG_M
`define DMG_M 256
`endif

// The same define and default as the design package, so R_BUILD is dmg_pkg::R
`ifndef DMG_R
`define DMG_R 2
`endif

package dmg_model_pkg;

  // ---------------------------------------------------------------------------
  // Design constants
  // ---------------------------------------------------------------------------
  localparam int M          = `DMG_M;
  localparam int LANES      = M / 8;
  localparam int SHIFT_W    = $clog2(M);
  localparam int R_BUILD    = `DMG_R;
  localparam int R_MOST     = 2;
  localparam int W_MIN      = 4;
  localparam int W_MAX      = 8 * R_BUILD;
  localparam int NB         = W_MAX + 4;

  // Stores sized for the largest build, so a model can run either R
  localparam int W_MOST     = 8 * R_MOST;
  localparam int NB_MOST    = W_MOST + 4;
  localparam int I_MAX      = 8;
  localparam int T_MAX      = 4;
  localparam int PHASES     = 4;
  localparam int D          = 5;
  localparam int A          = 2;
  localparam int C          = 2;
  localparam int X          = 4;
  localparam int F          = 6;
  localparam int BETA       = 1;

  localparam int DL         = 4;
  localparam int COLS       = 2;
  localparam int EDGES      = DL * COLS;
  localparam int BITS       = 2 * M;
  localparam int INFO_LANES = M / 4;
  localparam int Z_W        = SHIFT_W + 1;

  // Beats of a position at Z = M, the most that any Z takes
  localparam int BEATS      = 16;
  localparam int INFO_BEATS = 4;

  localparam int L_MAX      = 512;
  localparam int P_MIN      = 8;

  // Encoder empty slots: G is W_MAX + 3 of a two-processor decoder in every build
  localparam int L_RESET    = 64;
  localparam int ENC_GAP    = 19;

  localparam int LLR_MAX    = 127;
  localparam int CHAN_MAX   = 31;
  localparam int MSG_MAX    = 31;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int        ADDR_ID            = 'h000;
  localparam int        ADDR_PARAM         = 'h004;
  localparam int        ADDR_CTRL          = 'h008;
  localparam int        ADDR_COMMAND       = 'h00C;
  localparam int        ADDR_STATUS        = 'h010;
  localparam int        ADDR_IRQ_STATUS    = 'h014;
  localparam int        ADDR_IRQ_ENABLE    = 'h018;
  localparam int        ADDR_VERSION       = 'h01C;
  localparam int        ADDR_CFG_W         = 'h020;
  localparam int        ADDR_CFG_I         = 'h024;
  localparam int        ADDR_CFG_P         = 'h028;
  localparam int        ADDR_CFG_L         = 'h02C;
  localparam int        ADDR_CFG_T         = 'h030;
  localparam int        ADDR_CFG_J         = 'h034;
  localparam int        ADDR_CFG_Z         = 'h038;
  localparam int        ADDR_CFG_ES        = 'h03C;
  localparam int        ADDR_DEC_ACTIVE    = 'h040;
  localparam int        ADDR_DEC_ACTIVE_L  = 'h044;
  localparam int        ADDR_ENC_ACTIVE    = 'h048;
  localparam int        ADDR_ENC_ACTIVE_L  = 'h04C;
  localparam int        ADDR_CAPABILITY    = 'h050;
  localparam int        ADDR_CFG_PM        = 'h054;
  localparam int        ADDR_DEC_ACTIVE_PM = 'h058;
  localparam int        ADDR_ENC_ACTIVE_PM = 'h05C;
  localparam int        ADDR_COUNTERS      = 'h080;
  localparam int        ADDR_TABLE         = 'h100;

  localparam bit [31:0] ID_VALUE           = 32'h444D_4701;
  localparam bit [31:0] VERSION_VALUE      = 32'h0000_0107;

  localparam int CNT_POSITIONS  = 0;
  localparam int CNT_CORRECTED  = 1;
  localparam int CNT_UNSAT      = 2;
  localparam int CNT_CADENCE    = 3;
  localparam int CNT_RECON_DROP = 4;
  localparam int CNT_UNSAT_POS  = 5;
  localparam int CNT_ENC_LATE   = 6;
  localparam int CNT_ENC_LAST   = 7;
  localparam int CNT_SKIP       = 8;
  localparam int COUNTERS       = 9;

  localparam int IRQ_REFUSED    = 0;
  localparam int IRQ_CADENCE    = 1;
  localparam int IRQ_RECON_DROP = 2;
  localparam int IRQ_UNSAT      = 3;
  localparam int IRQ_ENC_ERR    = 4;
  localparam int IRQ_DEC_TAKE   = 5;
  localparam int IRQ_BITS       = 6;

  // ---------------------------------------------------------------------------
  // Status codes
  // ---------------------------------------------------------------------------
  localparam int CODE_OK          = 0;
  localparam int CODE_W_RANGE     = 1;
  localparam int CODE_I_RANGE     = 2;
  localparam int CODE_P_RANGE     = 3;
  localparam int CODE_L_RANGE     = 4;
  localparam int CODE_T_RANGE     = 5;
  localparam int CODE_FIT_SLOT    = 6;
  localparam int CODE_FIT_WB      = 7;
  localparam int CODE_J_RANGE     = 8;
  localparam int CODE_Z_RANGE     = 9;
  localparam int CODE_SHIFT_RANGE = 10;
  localparam int CODE_FIT_BEATS   = 11;
  localparam int CODE_PUNCT_ALL   = 12;
  localparam int CODE_NONE        = 15;

  // ---------------------------------------------------------------------------
  // Shipped table
  // ---------------------------------------------------------------------------
  typedef logic [SHIFT_W-1:0]       shift_t;
  typedef shift_t [3:0][3:0][1:0]   table_t;

  `include "dmg_shipped_table.svh"

  // ---------------------------------------------------------------------------
  // Frame words
  // ---------------------------------------------------------------------------
  typedef bit [M-1:0]    column_t;
  typedef bit [BITS-1:0] position_t;

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  function automatic longint wide(int value);
    return longint'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  `include "dmg_model_cfg.svh"
  `include "dmg_model_code.svh"
  `include "dmg_model_engine.svh"
  `include "dmg_model_encoder.svh"
  `include "dmg_model_core.svh"

endpackage
