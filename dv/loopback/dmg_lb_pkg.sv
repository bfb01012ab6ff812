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

  // Far decoder variant from +FAR=A or +FAR=B, B without it
  function automatic bit far_variant_a();
    string far;
    if (!$value$plusargs("FAR=%s", far)) return 1'b0;
    if (far != "A" && far != "B") $fatal(1, "+FAR=%s names no variant, A or B", far);
    return far == "A";
  endfunction

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  `include "dmg_lb_code.svh"
  `include "dmg_lb_items.svh"
  `include "dmg_lb_source.svh"
  `include "dmg_lb_monitor.svh"
  `include "dmg_lb_line.svh"
  `include "dmg_lb_far_check.svh"
  `include "dmg_lb_model_check.svh"
  `include "dmg_lb_env.svh"
  `include "dmg_lb_tests.svh"

endpackage
