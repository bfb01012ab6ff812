// =============================================================================
// dmg_enc_formal_core.sv : encoder at one fixed set, with its checks
// =============================================================================

module dmg_enc_formal_core
  import dmg_pkg::*;
#(
    parameter int unsigned SET_W = 4,
    parameter int unsigned SET_I = 2,
    parameter int unsigned SET_P = 20,
    parameter int unsigned SET_L = 16,
    parameter int unsigned SET_T = 3,
    parameter int unsigned SET_J = J_MAX,
    parameter int unsigned SET_Z = M,

    // Each frame takes the J on frame_j at its first beat, not SET_J
    parameter bit SWITCH_J = 1'b0,
    // Each frame takes Z = M while frame_full is set at its first beat
    parameter bit SWITCH_Z = 1'b0,
    // Each frame takes the masks on frame_pm at its first beat, which
    // otherwise hold one value for the whole trace
    parameter bit SWITCH_PM = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // CTRL.ENC_EN, the J of the pending set, 3 or 4, the choice of its Z
    // and its masks
    input logic           enable,
    input logic [J_W-1:0] frame_j,
    input logic           frame_full,
    input punct_set_t     frame_pm,

    // Information input
    input  logic              s_info_tvalid,
    output logic              s_info_tready,
    input  logic [INFO_W-1:0] s_info_tdata,
    input  logic              s_info_tlast,

    // Choice of the tracked beat
    input logic             track,
    input logic [POS_W-1:0] track_pos,
    input logic [      1:0] track_beat,

    // Coded output
    output logic                   m_coded_tvalid,
    output logic [    CODED_W-1:0] m_coded_tdata,
    output logic [LINE_USER_W-1:0] m_coded_tuser,
    output logic                   m_coded_tlast
);

  `include "dmg_formal_set.svh"

  // Rules of the sets without their masks, with masks that any fitting masks
  // also pass
  localparam cfg_t SET = formal_set(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J, SET_Z);
  localparam int unsigned SET_CODE = formal_set_code(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J,
                                                     SET_Z, FORMAL_FEWEST);

  localparam cfg_t SET_FULL = formal_set(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J, M);
  localparam int unsigned SET_FULL_CODE = formal_set_code(SET_W, SET_I, SET_P, SET_L, SET_T, SET_J,
                                                          M, FORMAL_FEWEST);
  if (SET_CODE != 0) begin : g_set_check
    $error("set refused by the rules of the specification");
  end
  if (SWITCH_Z && (SET_FULL_CODE != 0)) begin : g_full_set_check
    $error("set at Z = M refused by the rules of the specification");
  end

  // ---------------------------------------------------------------------------
  // Register file side
  // ---------------------------------------------------------------------------
  // The set stays pending, so every frame takes it at its first beat.
  enc_ctrl_t      ctrl;
  enc_table_req_t table_req;
  enc_table_rsp_t table_rsp;
  logic [J_W-1:0] pending_j;
  quarter_t       pending_quarter;
  punct_set_t     pending_pm;

  // Status and the decoder side of the code table are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  enc_status_t                          status;
  cfg_t                                 applied;
  logic         [CONTEXTS-1:0][I_W-1:0] ctx_iter;
  issue_t                               issue;
  group_hot_t                           issue_hot;
  query_edges_t                         query_edges;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pending_j          = SWITCH_J ? frame_j : J_W'(SET_J);
    ctrl.pending_valid = 1'b1;
    ctrl.pending       = (SWITCH_Z && frame_full) ? SET_FULL : SET;
    ctrl.pending.j     = pending_j;
    pending_pm         = frame_pm;
    ctrl.pending.pm    = pending_pm;
    pending_quarter    = last_quarter(ctrl.pending.z);
    ctrl.enable        = enable;
  end

  // The masks are any that APPLY accepts with the pending set, whose other
  // rules hold by the check above. Without the switch they hold the value of
  // the first cycle, which a register without reset keeps, so they are a
  // free constant of the trace.
`ifdef FORMAL
  punct_set_t fixed_pm_q;

  always_ff @(posedge clk) begin
    fixed_pm_q <= frame_pm;
  end

  always_comb begin
    assume ((pending_j == J_W'(J_MIN)) || (pending_j == J_W'(J_MAX)));
    if (SWITCH_Z && frame_full) begin
      assume (formal_mask_code(SET_P, M, pending_pm) == 0);
    end else begin
      assume (formal_mask_code(SET_P, SET_Z, pending_pm) == 0);
    end
    if (!SWITCH_PM) begin
      assume (frame_pm == fixed_pm_q);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Encoder and its code table context
  // ---------------------------------------------------------------------------
  dmg_encoder #(
      .enc_ctrl_t  (enc_ctrl_t),
      .enc_status_t(enc_status_t),
      .enc_req_t   (enc_table_req_t),
      .enc_rsp_t   (enc_table_rsp_t),
      .enc_check_t (enc_check_t),
      .enc_cut_t   (enc_cut_t),
      .enc_take_t  (enc_take_t),
      .enc_input_t (enc_input_t)
  ) u_encoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (ctrl),
      .status        (status),
      .table_req     (table_req),
      .table_rsp     (table_rsp),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  dmg_code_table #(
      .cfg_t        (cfg_t),
      .ctx_t        (ctx_t),
      .frame_start_t(frame_start_t),
      .issue_req_t  (issue_req_t),
      .issue_t      (issue_t),
      .group_hot_t  (group_hot_t),
      .exit_req_t   (exit_req_t),
      .query_edges_t(query_edges_t),
      .enc_req_t    (enc_table_req_t),
      .enc_rsp_t    (enc_table_rsp_t),
      .ENCODER      (1'b1)
  ) u_code_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start('0),
      .pending    (SET),
      .applied    (applied),
      .ctx_iter   (ctx_iter),
      .issue_req  ('0),
      .issue      (issue),
      .issue_hot  (issue_hot),
      .query_req  ('0),
      .query_edges(query_edges),
      .enc_req    (table_req),
      .enc_rsp    (table_rsp)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  dmg_encoder_props #(
      .SET_P(SET_P),
      .SET_L(SET_L)
  ) u_encoder_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .pending_j     (pending_j),
      .pending_quarter(pending_quarter),
      .pending_pm    (pending_pm),
      .track         (track),
      .track_pos     (track_pos),
      .track_beat    (track_beat),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  dmg_encoder_invariants #(
      .SET_W(SET_W),
      .SET_P(SET_P),
      .SET_L(SET_L),
      .SET_T(SET_T),
      .SET_Z(SET_Z),
      .SWITCH_Z(SWITCH_Z),
      .SET  (SET),
      .SET_FULL(SET_FULL)
  ) u_encoder_invariants (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Proof start
  // ---------------------------------------------------------------------------
  dmg_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
