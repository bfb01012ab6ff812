// =============================================================================
// dmg_formal_core.sv : decoder core at one fixed set, with its checks
// =============================================================================

module dmg_formal_core
  import dmg_pkg::*;
#(
    parameter bit          EXIT_ORDER = 1'b1,
    parameter bit          WRITEBACK  = 1'b1,
    parameter int unsigned SET_W      = 4,
    parameter int unsigned SET_I      = 2,
    parameter int unsigned SET_P      = 16,
    parameter int unsigned SET_L      = 16,
    parameter int unsigned SET_T      = 1,
    parameter int unsigned SET_J      = J_MAX,
    parameter int unsigned SET_Z      = M,

    // Each start of frame takes the J on frame_j, not SET_J
    parameter bit          SWITCH_J   = 1'b0,
    // Each start of frame takes the masks on frame_pm, which otherwise hold
    // one value for the whole trace
    parameter bit          SWITCH_PM  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // CTRL.DEC_EN as left by a write completing in this cycle, the J of the
    // pending set, 3 or 4, its ES and its masks
    input logic           enable,
    input logic [J_W-1:0] frame_j,
    input logic           frame_es,
    input punct_set_t     frame_pm,

    // Line input
    input logic                   line_valid,
    input logic [     LINE_W-1:0] line_data,
    input logic [LINE_USER_W-1:0] line_user,
    input logic                   line_last,

    // Decoder output, without its data
    output logic                  m_tvalid,
    output logic [OUT_USER_W-1:0] m_tuser,
    output logic                  m_tlast
);

  `include "dmg_formal_set.svh"

  localparam cfg_t SET = formal_set(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J, SET_Z);

  // Rules of the set without its masks, with masks that any fitting masks
  // also pass
  localparam int unsigned SET_CODE = formal_set_code(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J,
                                                     SET_Z, FORMAL_FEWEST);

  if (SET_CODE != 0) begin : g_set_check
    $error("set refused by the rules of the specification");
  end

  // ---------------------------------------------------------------------------
  // Register file side
  // ---------------------------------------------------------------------------
  // The set stays pending, so the first start of frame takes it and every
  // later one takes it again, which leaves the applied set unchanged but for
  // J, ES and the masks.
  dec_ctrl_t                ctrl;
  logic                     enable_q;
  logic        [   J_W-1:0] pending_j;
  punct_set_t               pending_pm;

  // Counts and output data are not checked here, and of the status only the
  // skip count
  /* verilator lint_off UNUSEDSIGNAL */
  dec_status_t              status;
  exit_stats_t              stats;
  logic        [SOFT_W-1:0] m_tdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // A start of frame on the line in cycle n sees DEC_EN as written in cycle n
  // or earlier, like a set applied in cycle n.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= enable;
    end
  end

  always_comb begin
    pending_j          = SWITCH_J ? frame_j : J_W'(SET_J);
    pending_pm         = frame_pm;
    ctrl.pending_valid = 1'b1;
    ctrl.pending       = SET;
    ctrl.pending.j     = pending_j;
    ctrl.pending.es    = frame_es;
    ctrl.pending.pm    = pending_pm;
    ctrl.enable        = enable_q;
    ctrl.enable_next   = enable;
    ctrl.sync_set      = 1'b0;
  end

  // The masks are any that APPLY accepts with the set, whose other rules hold
  // by the check above. Without the switch they hold the value of the first
  // cycle, which a register without reset keeps, so they are a free constant
  // of the trace.
`ifdef FORMAL
  punct_set_t fixed_pm_q;

  always_ff @(posedge clk) begin
    fixed_pm_q <= frame_pm;
  end

  always_comb begin
    assume ((pending_j == J_W'(J_MIN)) || (pending_j == J_W'(J_MAX)));
    assume (formal_mask_code(SET_P, SET_Z, pending_pm) == 0);
    if (!SWITCH_PM) begin
      assume (frame_pm == fixed_pm_q);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  dmg_decoder_core #(
      .cfg_t       (cfg_t),
      .dec_ctrl_t  (dec_ctrl_t),
      .dec_status_t(dec_status_t),
      .exit_stats_t(exit_stats_t),
      .VARIANT_A   (1'b0)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_valid(line_valid),
      .line_data (line_data),
      .line_user (line_user),
      .line_last (line_last),
      .ctrl      (ctrl),
      .status    (status),
      .stats     (stats),
      .enc_req   ('0),
      .enc_rsp   (),
      .m_tvalid  (m_tvalid),
      .m_tdata   (m_tdata),
      .m_tuser   (m_tuser),
      .m_tlast   (m_tlast)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  if (EXIT_ORDER) begin : g_exit_order
    dmg_exit_order_props u_exit_order_props (
        .clk       (clk),
        .rst_n     (rst_n),
        .set_w     (SET.w),
        .set_p     (SET.p),
        .set_l     (SET.l),
        .set_quarter(last_quarter(SET.z)),
        .pending_j (pending_j),
        .pending_pm(pending_pm),
        .enable    (enable),
        .line_valid(line_valid),
        .line_user (line_user),
        .m_tvalid  (m_tvalid),
        .m_tuser   (m_tuser),
        .m_tlast   (m_tlast)
    );

    dmg_exit_order_invariants #(
        .SET_W(SET_W),
        .SET_P(SET_P),
        .SET_L(SET_L),
        .SET_Z(SET_Z)
    ) u_exit_order_invariants (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable_q(enable_q)
    );

    dmg_window_copy_props u_window_copy_props (
        .clk  (clk),
        .rst_n(rst_n)
    );
  end

  if (WRITEBACK) begin : g_writeback
    dmg_writeback_props #(
        .SET_W(SET_W)
    ) u_writeback_props (
        .clk      (clk),
        .rst_n    (rst_n),
        .issue_req(u_core.issue_req),
        .issue    (u_core.issue),
        .wb_req   (u_core.wb_req),
        .msg_write(u_core.msg_write),
        .commit   (u_core.commit),
        .wb_sel   (u_core.wb_sel),
        .wb_we    (u_core.wb_we)
    );

    dmg_writeback_invariants #(
        .SET_W(SET_W),
        .SET_I(SET_I),
        .SET_P(SET_P),
        .SET_L(SET_L)
    ) u_writeback_invariants (
        .clk  (clk),
        .rst_n(rst_n)
    );

    // ES of the frame context that each request names
    logic [R-1:0] request_es;

    always_comb begin
      for (int p = 0; p < R; p++) begin
        request_es[p] = 1'b0;
        for (int x = 0; x < CONTEXTS; x++) begin
          if (u_core.issue_req[p].ctx == ctx_id_t'(x)) begin
            request_es[p] = u_core.u_code_table.context_q[x].es;
          end
        end
      end
    end

    // With free flags the settled bits are any that a run can build, which
    // the induction cannot tell from bits that no run builds. The settle proof
    // shows that a first visit is never skipped, so this proof takes it as given.
`ifdef FORMAL
    always_comb begin
      for (int p = 0; p < R; p++) begin
        assume (!(u_core.issue_req[p].valid && u_core.issue_req[p].first && u_core.skip[p]));
      end
    end
`endif

    dmg_skip_props u_skip_props (
        .clk      (clk),
        .rst_n    (rst_n),
        .issue_req(u_core.issue_req),
        .skip     (u_core.skip),
        .es       (request_es),
        .issue    (u_core.issue),
        .issue_hot(u_core.issue_hot),
        .wb_req   (u_core.wb_req),
        .msg_write(u_core.msg_write),
        .wb_we    (u_core.wb_we),
        .wb_enable(u_core.wb_enable),
        .skipped  (status.skipped)
    );
  end

  // Settled bits against the stopping rule. The settle proof covers them with
  // free flags, so the decoder proofs leave them to the simulator.
`ifndef FORMAL
  dmg_settle_props u_settle_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (u_core.grid),
      .window_w  (u_core.applied.w),
      .recon_drop(u_core.slot_status.recon_drop),
      .req       (u_core.settle_req),
      .skip      (u_core.skip),
      .visit     (u_core.visit),
      .skipped   (u_core.skipped),
      .flags     (u_core.wb_flags)
  );
`endif

  // ---------------------------------------------------------------------------
  // Proof start
  // ---------------------------------------------------------------------------
  dmg_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
