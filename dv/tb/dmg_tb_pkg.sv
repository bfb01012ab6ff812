// =============================================================================
// dmg_tb_pkg.sv : top-level testbench classes and tests
// =============================================================================

`timescale 1ns / 1ps

`ifndef DMG_R
`define DMG_R 2
`endif

package dmg_tb_pkg;
  import dmg_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  // A 10 ns period stands in for 96 MHz so that cycles are whole nanoseconds
  localparam int CLOCK_PERIOD = 10;
  localparam int FIRST_EDGE   = CLOCK_PERIOD / 2;

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // Beat counts at Z = M. A frame of Q quarters (Q = 4Z/M) takes 4Q line
  // beats per position, and a tail position starts at beat 2Q.
  localparam int SLOT_BEATS  = 16;
  localparam int TAIL_START  = 8;
  localparam int QUARTERS    = 4;
  localparam int QUARTER     = M / 4;
  localparam int P_LEAST     = 8;
  localparam int HARD_LANES  = M / 4;
  localparam int SOFT_WIDTH  = 8 * LANES;
  localparam int LINE_WIDTH  = 6 * LANES;

  // ---------------------------------------------------------------------------
  // Protographs
  // ---------------------------------------------------------------------------
  // J = 4 is the (4,8) protograph of release 1.0, J = 3 the (3,6) protograph
  localparam int J_LEAST     = 3;

  // ---------------------------------------------------------------------------
  // Row processors
  // ---------------------------------------------------------------------------
  // Sets are sized from the CAPABILITY register. The build's own R is used
  // only to check that register and to decide whether a test can run.
  localparam int BUILD_R     = `DMG_R;
  localparam int ENC_SLOTS   = 19;     // empty encoder slots, every build
  localparam int WIDE_W      = 8;      // largest W of a one-processor build

`ifdef DMG_VARIANT_A
  localparam bit VARIANT_A   = 1'b1;
  localparam int OUT_WIDTH   = HARD_LANES;
  localparam int OUT_BEATS   = 4;
  localparam int OUT_TAIL    = 4;
`else
  localparam bit VARIANT_A   = 1'b0;
  localparam int OUT_WIDTH   = SOFT_WIDTH;
  localparam int OUT_BEATS   = 16;
  localparam int OUT_TAIL    = 8;
`endif

  // Beats of a position at Q quarters
  function automatic int line_beats(int q);
    return 4 * q;
  endfunction

  function automatic int tail_beat(int q);
    return 2 * q;
  endfunction

  function automatic int out_beats(int q);
    return VARIANT_A ? q : 4 * q;
  endfunction

  function automatic int out_tail_beats(int q);
    return VARIANT_A ? q : 2 * q;
  endfunction

  // Bits of a puncturing mask, parity beats of a position at Z = M
  localparam int MASK_BITS   = 8;

  // Bit of a position carried by lane i of line beat k. Bit b of a position
  // is information bit b below Z and parity bit b - Z above, so the parity
  // column starts on beat 2Q whatever Q is.
  function automatic int beat_bit(int k, int q, int i);
    return k * LANES + i;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam bit [11:0] REG_ID              = 12'h000;
  localparam bit [11:0] REG_PARAM           = 12'h004;
  localparam bit [11:0] REG_CTRL            = 12'h008;
  localparam bit [11:0] REG_COMMAND         = 12'h00C;
  localparam bit [11:0] REG_STATUS          = 12'h010;
  localparam bit [11:0] REG_IRQ_STATUS      = 12'h014;
  localparam bit [11:0] REG_IRQ_ENABLE      = 12'h018;
  localparam bit [11:0] REG_VERSION         = 12'h01C;
  localparam bit [11:0] REG_CFG_W           = 12'h020;
  localparam bit [11:0] REG_CFG_I           = 12'h024;
  localparam bit [11:0] REG_CFG_P           = 12'h028;
  localparam bit [11:0] REG_CFG_L           = 12'h02C;
  localparam bit [11:0] REG_CFG_T           = 12'h030;
  localparam bit [11:0] REG_DEC_ACTIVE      = 12'h040;
  localparam bit [11:0] REG_DEC_ACTIVE_L    = 12'h044;
  localparam bit [11:0] REG_ENC_ACTIVE      = 12'h048;
  localparam bit [11:0] REG_ENC_ACTIVE_L    = 12'h04C;
  localparam bit [11:0] REG_CNT_POSITIONS   = 12'h080;
  localparam bit [11:0] REG_CNT_CORRECTED   = 12'h084;
  localparam bit [11:0] REG_CNT_UNSAT       = 12'h088;
  localparam bit [11:0] REG_CNT_CADENCE     = 12'h08C;
  localparam bit [11:0] REG_CNT_RECON_DROP  = 12'h090;
  localparam bit [11:0] REG_CNT_UNSAT_POS   = 12'h094;
  localparam bit [11:0] REG_CNT_ENC_LATE    = 12'h098;
  localparam bit [11:0] REG_CNT_ENC_LAST    = 12'h09C;
  localparam bit [11:0] REG_CNT_SKIP        = 12'h0A0;
  localparam bit [11:0] REG_TABLE           = 12'h100;

  localparam bit [11:0] REG_CFG_J           = 12'h034;
  localparam bit [11:0] REG_CFG_Z           = 12'h038;
  localparam bit [11:0] REG_CFG_ES          = 12'h03C;
  localparam bit [11:0] REG_CAPABILITY      = 12'h050;
  localparam bit [11:0] REG_CFG_PM          = 12'h054;
  localparam bit [11:0] REG_DEC_ACTIVE_PM   = 12'h058;
  localparam bit [11:0] REG_ENC_ACTIVE_PM   = 12'h05C;
  localparam bit [31:0] CFG_Z_MASK          = 32'((2 * M) - 1);

  localparam int        TABLE_ENTRIES       = 32;
  localparam bit [31:0] ID_EXPECTED         = 32'h444D_4701;
  localparam bit [31:0] VERSION_EXPECTED    = 32'h0000_0107;

  // DEC_ACTIVE and ENC_ACTIVE fields
  localparam bit [31:0] ACTIVE_MASK         = 32'h00FF_FFFF;
  localparam int        ACTIVE_W_HIGH       = 11;
  localparam int        ACTIVE_ES           = 15;

  // Counters from CNT_POSITIONS up, CNT_SKIP last
  localparam int        COUNTER_REGS        = 9;

  // STATUS fields
  localparam int        STATUS_DEC_PENDING  = 8;
  localparam int        STATUS_ENC_PENDING  = 9;
  localparam int        STATUS_DEC_IDLE     = 10;
  localparam int        STATUS_DEC_WAIT     = 11;

  // IRQ_STATUS bits
  localparam int        EVENT_REFUSED       = 0;
  localparam int        EVENT_CADENCE       = 1;
  localparam int        EVENT_RECON_DROP    = 2;
  localparam int        EVENT_UNSAT         = 3;
  localparam int        EVENT_ENC_ERR       = 4;
  localparam int        EVENT_DEC_TAKE      = 5;

  // Status codes of an APPLY
  localparam int        STATUS_OK           = 0;
  localparam int        STATUS_W_RANGE      = 1;
  localparam int        STATUS_I_RANGE      = 2;
  localparam int        STATUS_P_RANGE      = 3;
  localparam int        STATUS_L_RANGE      = 4;
  localparam int        STATUS_T_RANGE      = 5;
  localparam int        STATUS_FIT_SLOT     = 6;
  localparam int        STATUS_FIT_WB       = 7;
  localparam int        STATUS_J_RANGE      = 8;
  localparam int        STATUS_Z_RANGE      = 9;
  localparam int        STATUS_SHIFT_RANGE  = 10;
  localparam int        STATUS_FIT_BEATS    = 11;
  localparam int        STATUS_PUNCT_ALL    = 12;
  localparam int        STATUS_NONE         = 15;

  // ---------------------------------------------------------------------------
  // Kinds
  // ---------------------------------------------------------------------------
  typedef enum int {
    TABLE_RANDOM,
    TABLE_ZERO,
    TABLE_TOP,
    TABLE_EQUAL,
    TABLE_SHIPPED,
    TABLE_RECOMMENDED
  } table_kind_e;

  typedef enum int {
    DATA_NOISY,
    DATA_CODEWORD,
    DATA_RANDOM,
    DATA_ZERO,
    DATA_SATURATED
  } data_kind_e;

  typedef enum int {
    ERR_MISSING_BEAT,
    ERR_MISSING_SOF,
    ERR_EXTRA_BEAT,
    ERR_TAIL_EARLY,
    ERR_SOF_INSIDE,
    ERR_SOF_OFF_GRID,
    ERR_TLAST_EARLY,
    ERR_TLAST_MISSING,
    ERR_LATE_LAST_BEAT,
    ERR_STRAY_BEFORE
  } error_kind_e;

  typedef enum int {
    FATE_ACCEPTED,
    FATE_DROPPED_CADENCE,
    FATE_DROPPED_RECON,
    FATE_IGNORED
  } fate_e;

  // ---------------------------------------------------------------------------
  // APB transfers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } dmg_apb_request_t;

  typedef struct packed {
    bit [31:0] data;
    bit        error;
  } dmg_apb_response_t;

  // ---------------------------------------------------------------------------
  // Cycle count
  // ---------------------------------------------------------------------------
  // Cycle n runs from rising edge n to rising edge n + 1
  function automatic longint now();
    if ($time < FIRST_EDGE) return -1;
    return longint'(($time - FIRST_EDGE) / CLOCK_PERIOD);
  endfunction

  function automatic bit at_edge();
    return $time >= FIRST_EDGE && ($time - FIRST_EDGE) % CLOCK_PERIOD == 0;
  endfunction

  function automatic longint max_long(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // ---------------------------------------------------------------------------
  // Recommended (3,6) table
  // ---------------------------------------------------------------------------
  // Named from dv/tb, so that every file list that builds this package finds it
  `include "../tests/cases/dmg_recommended_j3.svh"

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  `include "dmg_tb_items.svh"
  `include "dmg_tb_agents.svh"
  `include "dmg_tb_codec.svh"
  `include "dmg_tb_checkers.svh"
  `include "dmg_tb_es.svh"
  `include "dmg_tb_env.svh"
  `include "dmg_tb_tests.svh"
  `include "dmg_tb_tests_extra.svh"
  `include "dmg_tb_tests_counters.svh"
  `include "dmg_tb_tests_codec.svh"
  `include "dmg_tb_tests_tables.svh"
  `include "dmg_tb_tests_j.svh"
  `include "dmg_tb_tests_z.svh"
  `include "dmg_tb_tests_mutants_z.svh"
  `include "dmg_tb_tests_cover_z.svh"
  `include "dmg_tb_tests_r.svh"
  `include "dmg_tb_tests_es.svh"
  `include "dmg_tb_tests_punct.svh"
  `include "dmg_tb_tests_claim.svh"

endpackage
