// =============================================================================
// dmg_lb_pkg.sv : loopback bench classes and tests
// =============================================================================

`timescale 1ns / 1ps

`ifndef DMG_R
`define DMG_R 2
`endif

package dmg_lb_pkg;
  import dmg_model_pkg::*;
  import dmg_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Loopback constants
  // ---------------------------------------------------------------------------
  // G = 19 empty slots before a frame that changes W or P, and L_R + G after
  // reset with L_R = 64, in every build
  localparam int ENCODER_GAP  = 19;
  localparam int RESET_SLOTS  = 64 + ENCODER_GAP;
  localparam int RESET_PERIOD = 16;

  // Row processors of the build, which CAPABILITY must report
  localparam int        BUILD_R         = `DMG_R;
  localparam bit [11:0] CAPABILITY_ADDR = 12'h050;

  // CFG_PM word of a set's masks, PM[q] in byte q
  function automatic bit [31:0] pm_word(dmg_cfg set);
    bit [31:0] word = '0;
    foreach (set.PM[q]) word[8 * q +: 8] = 8'(set.PM[q]);
    return word;
  endfunction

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
  `include "dmg_lb_fit.svh"
  `include "dmg_lb_code.svh"
  `include "dmg_lb_items.svh"
  `include "dmg_lb_source.svh"
  `include "dmg_lb_monitor.svh"
  `include "dmg_lb_line.svh"
  `include "dmg_lb_far_check.svh"
  `include "dmg_lb_model_check.svh"
  `include "dmg_lb_env.svh"
  `include "dmg_lb_tests.svh"
  `include "dmg_lb_stream.svh"
  `include "dmg_lb_tests_punct.svh"
  `include "dmg_lb_registry.svh"

endpackage
