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
    parameter int unsigned SET_T = 3
) (
    input logic clk,
    input logic rst_n,

    // CTRL.ENC_EN
    input logic enable,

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

  localparam cfg_t SET = '{
      shifts: CFG_RESET.shifts,
      t     : T_W'(SET_T),
      l     : L_W'(SET_L),
      p     : P_W'(SET_P),
      i     : I_W'(SET_I),
      w     : W_W'(SET_W)
  };

  if ((SET_W < W_MIN) || (SET_W > W_MAX) || (SET_I < 1) || (SET_I > I_MAX) ||
      (SET_P < P_MIN) || (SET_P > P_MAX) || (SET_L < L_MIN) || (SET_L > L_MAX) ||
      (SET_T < 1) || (SET_T > T_MAX)) begin : g_range_check
    $error("set out of range");
  end

  // ---------------------------------------------------------------------------
  // Register file side
  // ---------------------------------------------------------------------------
  // The set stays pending, so every frame takes it at its first beat.
  enc_ctrl_t      ctrl;
  enc_table_req_t table_req;
  enc_table_rsp_t table_rsp;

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
    ctrl.pending_valid = 1'b1;
    ctrl.pending       = SET;
    ctrl.enable        = enable;
  end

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
      .track         (track),
      .track_pos     (track_pos),
      .track_beat    (track_beat),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  // ---------------------------------------------------------------------------
  // Proof start
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // Registers start from any value, so the proof starts in reset. The reset
  // may fall again at any later cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
`endif

endmodule
