// =============================================================================
// dmg_decoder_core.sv : windowed decoder shared by both tops
// =============================================================================

module dmg_decoder_core
  import dmg_pkg::*;
#(
    parameter  type         cfg_t        = dmg_pkg::cfg_t,
    parameter  type         dec_ctrl_t   = dmg_pkg::dec_ctrl_t,
    parameter  type         dec_status_t = dmg_pkg::dec_status_t,
    parameter  type         exit_stats_t = dmg_pkg::exit_stats_t,
    parameter  type         enc_req_t    = dmg_pkg::enc_table_req_t,
    parameter  type         enc_rsp_t    = dmg_pkg::enc_table_rsp_t,
    parameter  bit          VARIANT_A    = 1'b0,
    localparam int unsigned DATA_W       = VARIANT_A ? HD_W : SOFT_W
) (
    input logic clk,
    input logic rst_n,

    // Line input
    input logic                   line_valid,
    input logic [     LINE_W-1:0] line_data,
    input logic [LINE_USER_W-1:0] line_user,
    input logic                   line_last,

    // Register file
    input  dec_ctrl_t   ctrl,
    output dec_status_t status,
    output exit_stats_t stats,

    // Encoder context in the code table, variant A only
    input  enc_req_t enc_req,
    output enc_rsp_t enc_rsp,

    // Decoder output, posteriors or hard decisions
    output logic                  m_tvalid,
    output logic [    DATA_W-1:0] m_tdata,
    output logic [OUT_USER_W-1:0] m_tuser,
    output logic                  m_tlast
);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  cfg_t                                 applied;
  logic         [CONTEXTS-1:0][I_W-1:0] ctx_iter;
  grid_t                                grid;
  slot_tag_t                            tag;
  frame_start_t                         frame_start;
  commit_t                              commit;
  issue_req_t   [       R-1:0]          issue_req;
  issue_t       [       R-1:0]          issue;
  group_hot_t   [       R-1:0]          issue_hot;
  settle_req_t  [       R-1:0]          settle_req;
  logic         [       R-1:0]          skip;
  logic         [       R-1:0]          skipped;
  visit_flags_t [       R-1:0]          wb_flags;
  dec_status_t                          slot_status;
  exit_req_t                            exit_req;
  bank_hot_t                            exit_hot;
  exit_req_t                            query;
  query_edges_t                         query_edges;

  dmg_slotter #(
      .cfg_t        (cfg_t),
      .dec_ctrl_t   (dec_ctrl_t),
      .dec_status_t (dec_status_t),
      .grid_t       (grid_t),
      .slot_tag_t   (slot_tag_t),
      .frame_start_t(frame_start_t),
      .commit_t     (commit_t)
  ) u_slotter (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_valid (line_valid),
      .line_data  (line_data),
      .line_user  (line_user),
      .line_last  (line_last),
      .ctrl       (ctrl),
      .applied    (applied),
      .status     (slot_status),
      .frame_start(frame_start),
      .grid       (grid),
      .tag        (tag),
      .commit     (commit)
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
      .enc_req_t    (enc_req_t),
      .enc_rsp_t    (enc_rsp_t),
      .ENCODER      (VARIANT_A)
  ) u_code_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .pending    (ctrl.pending),
      .applied    (applied),
      .ctx_iter   (ctx_iter),
      .issue_req  (issue_req),
      .skip       (skip),
      .issue      (issue),
      .issue_hot  (issue_hot),
      .skipped    (skipped),
      .query_req  (query),
      .query_edges(query_edges),
      .enc_req    (enc_req),
      .enc_rsp    (enc_rsp)
  );

  // Skipped row blocks are counted in the clock of their issue cycle, where
  // a cadence error of that line cycle is counted too
  always_comb begin
    status         = slot_status;
    status.skipped = '0;
    for (int p = 0; p < R; p++) begin
      status.skipped = status.skipped + SKIP_W'(skipped[p]);
    end
  end

  dmg_sequencer #(
      .cfg_t       (cfg_t),
      .grid_t      (grid_t),
      .slot_tag_t  (slot_tag_t),
      .issue_req_t (issue_req_t),
      .settle_req_t(settle_req_t),
      .exit_req_t  (exit_req_t),
      .bank_hot_t  (bank_hot_t)
  ) u_sequencer (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .tag       (tag),
      .idle      (slot_status.idle),
      .applied   (applied),
      .ctx_iter  (ctx_iter),
      .issue_req (issue_req),
      .settle_req(settle_req),
      .exit_req  (exit_req),
      .exit_hot  (exit_hot)
  );

  logic [R-1:0] visit;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      visit[p] = issue[p].valid;
    end
  end

  dmg_settle #(
      .grid_t       (grid_t),
      .settle_req_t (settle_req_t),
      .visit_flags_t(visit_flags_t)
  ) u_settle (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .window_w  (applied.w),
      .recon_drop(slot_status.recon_drop),
      .req       (settle_req),
      .visit     (visit),
      .skipped   (skipped),
      .flags     (wb_flags),
      .skip      (skip)
  );

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------
  group_sel_t [     R-1:0]                               issue_sel;
  post_t      [     R-1:0][ GROUPS-1:0][COLS-1:0][M-1:0] issue_post;
  group_sel_t [     R-1:0]                               wb_sel;
  group_hot_t [     R-1:0]                               wb_hot;
  post_t      [     R-1:0][ GROUPS-1:0][COLS-1:0][M-1:0] wb_data;
  logic       [     R-1:0][ GROUPS-1:0][COLS-1:0]        wb_we;
  group_hot_t [     R-1:0]                               wb_enable;
  post_t      [     R-1:0][ GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata;
  logic       [BANK_W-1:0]                               exit_bank;
  position_t                                             exit_data;
  logic       [     R-1:0][ENTRY_W-1:0]                  issue_entry;
  logic       [     R-1:0]                               issue_first;
  msg_row_t   [     R-1:0]                               issue_state;
  msg_write_t [     R-1:0]                               msg_write;

  for (genvar p = 0; p < R; p++) begin : g_issue
    assign issue_sel[p]   = issue[p].sel;
    assign issue_entry[p] = issue[p].entry;
    assign issue_first[p] = issue[p].first;
  end

  dmg_llr_store #(
      .commit_t   (commit_t),
      .position_t (position_t),
      .group_sel_t(group_sel_t),
      .group_hot_t(group_hot_t),
      .bank_hot_t (bank_hot_t)
  ) u_llr_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .commit    (commit),
      .issue_sel (issue_sel),
      .issue_hot (issue_hot),
      .issue_data(issue_post),
      .wb_sel    (wb_sel),
      .wb_hot    (wb_hot),
      .wb_data   (wb_data),
      .wb_enable (wb_enable),
      .wb_wdata  (wb_wdata),
      .exit_bank (exit_bank),
      .exit_hot  (exit_hot),
      .exit_data (exit_data)
  );

  dmg_msg_store #(
      .msg_row_t  (msg_row_t),
      .msg_write_t(msg_write_t)
  ) u_msg_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_entry(issue_entry),
      .read_first(issue_first),
      .read_data (issue_state),
      .write     (msg_write)
  );

  // ---------------------------------------------------------------------------
  // Row update and write-back
  // ---------------------------------------------------------------------------
  wb_req_t [R-1:0] wb_req;

  for (genvar p = 0; p < R; p++) begin : g_processor
    dmg_row_processor #(
        .issue_t    (issue_t),
        .msg_row_t  (msg_row_t),
        .msg_write_t(msg_write_t),
        .wb_req_t   (wb_req_t)
    ) u_row_processor (
        .clk        (clk),
        .rst_n      (rst_n),
        .issue      (issue[p]),
        .issue_post (issue_post[p]),
        .issue_state(issue_state[p]),
        .wb_req     (wb_req[p]),
        .msg_write  (msg_write[p])
    );
  end

  // The write-back plans its pair from the issues, D - 1 cycles ahead
  dmg_delta_writeback #(
      .issue_t    (issue_t),
      .wb_req_t   (wb_req_t),
      .group_sel_t(group_sel_t),
      .group_hot_t(group_hot_t)
  ) u_delta_writeback (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .req      (wb_req),
      .wb_sel   (wb_sel),
      .wb_hot   (wb_hot),
      .wb_data  (wb_data),
      .wb_we    (wb_we),
      .wb_enable(wb_enable),
      .wb_wdata (wb_wdata),
      .flags    (wb_flags)
  );

  // ---------------------------------------------------------------------------
  // Exit
  // ---------------------------------------------------------------------------
  dmg_exit #(
      .grid_t       (grid_t),
      .exit_req_t   (exit_req_t),
      .query_edges_t(query_edges_t),
      .commit_t     (commit_t),
      .position_t   (position_t),
      .exit_stats_t (exit_stats_t),
      .bank_hot_t   (bank_hot_t),
      .VARIANT_A    (VARIANT_A)
  ) u_exit (
      .clk        (clk),
      .rst_n      (rst_n),
      .grid       (grid),
      .period     (applied.p),
      .req        (exit_req),
      .exit_bank  (exit_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (query),
      .query_edges(query_edges),
      .m_tvalid   (m_tvalid),
      .m_tdata    (m_tdata),
      .m_tuser    (m_tuser),
      .m_tlast    (m_tlast),
      .stats      (stats)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned RESULT_LAG = D - 1;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    group_sel_t         sel;
    issue_edges_t       edges;
  } issue_trace_t;

  logic [DATA_W+OUT_USER_W:0] beat;

  assign beat = {m_tdata, m_tuser, m_tlast};

  // Banks that the commit and each write-back port write in this cycle
  logic [NB-1:0]         commit_bank_hit;
  logic [ R-1:0][NB-1:0] port_bank_hit;
  logic [NB-1:0]         port_bank_shared;

  always_comb begin
    commit_bank_hit  = '0;
    port_bank_hit    = '0;
    port_bank_shared = '0;
    if (commit.valid && !$isunknown(commit.bank) && (int'(commit.bank) < NB)) begin
      commit_bank_hit[commit.bank] = 1'b1;
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        if ((wb_we[p][k] != '0) && !$isunknown(
                wb_sel[p][k]
            ) && (int'(wb_sel[p][k]) < GROUP_BANKS)) begin
          port_bank_hit[p][int'(wb_sel[p][k])*GROUPS+k] = 1'b1;
        end
      end
      for (int q = 0; q < p; q++) begin
        port_bank_shared = port_bank_shared | (port_bank_hit[p] & port_bank_hit[q]);
      end
    end
  end

  a_bank_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) port_bank_shared == '0)
  else $error("two write-back ports on one bank, mask %b", port_bank_shared);

  for (genvar p = 0; p < R; p++) begin : g_port_check
    a_commit_apart :
    assert property (@(posedge clk) disable iff (!rst_n) (commit_bank_hit & port_bank_hit[p]) == '0)
    else $error("commit and write-back port %0d on bank %0d", p, commit.bank);
  end

  // Live banks. A bank is live from its commit until the commit of the bank
  // before it in order, which comes one slot ahead of its own next commit, so
  // a read of a bank that is not live reads the previous position.
  logic [NB-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (commit.valid && !$isunknown(commit.bank) && (int'(commit.bank) < NB)) begin
      live_q[commit.bank] <= 1'b1;
      live_q[(int'(commit.bank)+1)%NB] <= 1'b0;
    end
  end

  for (genvar p = 0; p < R; p++) begin : g_processor_check
    // Issue trail, reset so that nothing reaches across a short reset
    issue_trace_t [RESULT_LAG-1:0] issue_trail;
    issue_trace_t                  issue_due;
    logic                          route_ok;
    logic                          entry_ok;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_trail <= '0;
      end else begin
        issue_trail[0] <= '{
            valid: issue[p].valid,
            entry: issue[p].entry,
            sel: issue[p].sel,
            edges: issue[p].edges
        };
        for (int k = 1; k < RESULT_LAG; k++) begin
          issue_trail[k] <= issue_trail[k-1];
        end
      end
    end

    always_comb begin
      issue_due = issue_trail[RESULT_LAG-1];
      route_ok  = (wb_req[p].sel == issue_due.sel) && (wb_req[p].edges == issue_due.edges);
      entry_ok  = msg_write[p].entry == issue_due.entry;
    end

    // Read before commit. The selects of an issue are carried D - 1 clocks to
    // the write-back of that issue, whose write enables tell which groups the
    // issue read. The enables are the row block's own, whichever port writes.
    group_sel_t [RESULT_LAG-1:0]             read_sel_q;
    logic       [RESULT_LAG-1:0][GROUPS-1:0] read_live_q;
    logic       [    GROUPS-1:0]             issue_live;
    logic       [    GROUPS-1:0]             wb_live;
    logic       [    GROUPS-1:0][  COLS-1:0] own_we;

    always_comb begin
      for (int k = 0; k < GROUPS; k++) begin
        issue_live[k] = !$isunknown(issue[p].sel[k]) && (int'(issue[p].sel[k]) < GROUP_BANKS) &&
            live_q[int'(issue[p].sel[k])*GROUPS+k];
        wb_live[k] = !$isunknown(wb_req[p].sel[k]) && (int'(wb_req[p].sel[k]) < GROUP_BANKS) &&
            live_q[int'(wb_req[p].sel[k])*GROUPS+k];
        for (int c = 0; c < COLS; c++) begin
          own_we[k][c] = wb_req[p].valid && wb_req[p].edges[k][c].present &&
                         !wb_req[p].edges[k][c].pinned;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_sel_q  <= '0;
        read_live_q <= '0;
      end else begin
        read_sel_q[0]  <= issue[p].sel;
        read_live_q[0] <= issue_live;
        for (int d = 1; d < RESULT_LAG; d++) begin
          read_sel_q[d]  <= read_sel_q[d-1];
          read_live_q[d] <= read_live_q[d-1];
        end
      end
    end

    for (genvar k = 0; k < GROUPS; k++) begin : g_read_check
      a_wb_follows_issue :
      assert property (@(posedge clk) disable iff (!rst_n)
        (own_we[k] != '0) |-> (read_sel_q[RESULT_LAG-1][k] == wb_req[p].sel[k]))
      else
        $error(
            "write-back select %0d of processor %0d group %0d unlike the issue %0d clocks before",
            wb_req[p].sel[k],
            p,
            k,
            RESULT_LAG
        );

      a_read_after_commit :
      assert property (@(posedge clk) disable iff (!rst_n)
        (own_we[k] != '0) |-> read_live_q[RESULT_LAG-1][k] && wb_live[k])
      else
        $error(
            "bank %0d of group %0d read by processor %0d before the commit of its position",
            wb_req[p].sel[k] * GROUPS + k,
            k,
            p
        );
    end

    // Every issue reaches write-back exactly D - 1 cycles later, with its own
    // selects, edges and message entry, so its write is visible at D.
    a_result_per_issue :
    assert property (@(posedge clk) disable iff (!rst_n) wb_req[p].valid == issue_due.valid)
    else $error("write-back request of processor %0d not D - 1 cycles after its issue", p);

    a_result_route :
    assert property (@(posedge clk) disable iff (!rst_n) wb_req[p].valid |-> route_ok)
    else $error("write-back request of processor %0d routed unlike its issue", p);

    a_message_per_result :
    assert property (@(posedge clk) disable iff (!rst_n) msg_write[p].valid == wb_req[p].valid)
    else $error("message write of processor %0d without its write-back request", p);

    a_message_entry :
    assert property (@(posedge clk) disable iff (!rst_n) msg_write[p].valid |-> entry_ok)
    else $error("message write of processor %0d to another entry than its issue read", p);
  end

  // Every request is issued or skipped once, so a row block leaves the window
  // after W I issues and skips of its frame, counted from its first visit
  issue_req_t [    R-1:0]      request_q;
  logic       [    R-1:0]      outcome;
  logic       [W_MAX-1:0][7:0] visit_count_q;
  logic       [W_MAX-1:0][7:0] visit_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= issue_req;
    end
  end

  always_comb begin
    for (int p = 0; p < R; p++) begin
      outcome[p] = issue[p].valid || skipped[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_count_q  <= '0;
      visit_expect_q <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        if (outcome[p] && request_q[p].first) begin
          visit_count_q[request_q[p].entry]  <= 8'd1;
          visit_expect_q[request_q[p].entry] <= 8'(applied.w * ctx_iter[request_q[p].ctx]);
        end else if (outcome[p]) begin
          visit_count_q[request_q[p].entry] <= visit_count_q[request_q[p].entry] + 8'd1;
        end
      end
    end
  end

  for (genvar p = 0; p < R; p++) begin : g_visit_check
    a_visit_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outcome[p] == request_q[p].valid) && !(issue[p].valid && skipped[p]) &&
        (!issue[p].valid || ((issue[p].entry == request_q[p].entry) &&
                             (issue[p].first == request_q[p].first))))
    else $error("request of processor %0d lost, doubled or issued unlike itself", p);

    a_visit_first_runs :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outcome[p] && request_q[p].first) |-> issue[p].valid)
    else $error("first visit of entry %0d skipped", request_q[p].entry);

    a_visit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (outcome[p] && request_q[p].first) |->
        (visit_count_q[request_q[p].entry] == visit_expect_q[request_q[p].entry]))
    else
      $error(
          "row block of entry %0d left after %0d of %0d issues and skips",
          request_q[p].entry,
          visit_count_q[request_q[p].entry],
          visit_expect_q[request_q[p].entry]
      );
  end

  a_skip_status :
  assert property (@(posedge clk) disable iff (!rst_n) int'(status.skipped) == $countones(skipped))
  else $error("skip count %0d unlike the skipped issues", status.skipped);

  // Output stream
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid && !stats.valid)
  else $error("decoder output valid during reset");

  a_quiet_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |=> !m_tvalid)
  else $error("decoder output valid in the first cycle after reset");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_tvalid))
  else $error("decoder output valid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> !$isunknown(beat))
  else $error("decoder output beat holds X");

  a_last_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_tlast |-> m_tvalid)
  else $error("decoder output TLAST without TVALID");
`endif

endmodule
