// =============================================================================
// dmg_lb_pkg.sv : loopback bench classes and tests
// =============================================================================

`timescale 1ns / 1ps

package dmg_lb_pkg;
  import dmg_model_pkg::*;
  import dmg_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Loopback constants
  // ---------------------------------------------------------------------------
  // The encoder leaves L_R + W_MAX + 3 empty slots after reset, L_R = 64
  localparam int RESET_SLOTS  = 64 + W_MAX + 3;
  localparam int RESET_PERIOD = 16;

`ifdef DMG_VARIANT_A
  localparam bit FAR_VARIANT_A = 1'b1;
`else
  localparam bit FAR_VARIANT_A = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  `include "dmg_lb_standin.svh"
  `include "dmg_lb_items.svh"
  `include "dmg_lb_source.svh"
  `include "dmg_lb_monitor.svh"
  `include "dmg_lb_line.svh"
  `include "dmg_lb_far_check.svh"
  `include "dmg_lb_tx_check.svh"
  `include "dmg_lb_env.svh"
  `include "dmg_lb_tests.svh"

endpackage
