// =============================================================================
// dmg_exit.sv : exit capture, syndrome, counts and decoder output
// =============================================================================

module dmg_exit
  import dmg_pkg::*;
#(
  parameter  type         grid_t        = dmg_pkg::grid_t,
  parameter  type         exit_req_t    = dmg_pkg::exit_req_t,
  parameter  type         query_edges_t = dmg_pkg::query_edges_t,
  parameter  type         commit_t      = dmg_pkg::commit_t,
  parameter  type         position_t    = dmg_pkg::position_t,
  parameter  type         exit_stats_t  = dmg_pkg::exit_stats_t,
  parameter  type         bank_hot_t    = dmg_pkg::bank_hot_t,
  parameter  bit          VARIANT_A     = 1'b0,
  localparam int unsigned DATA_W        = VARIANT_A ? HD_W : SOFT_W
) (
  input logic clk,
  // The assertions sample rst_n through disable iff, which lint takes for a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n,
  /* verilator lint_on SYNCASYNCNET */

  // Slot grid and applied period, grid.first and grid.last are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input grid_t           grid,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic  [P_W-1:0] period,

  // Capture of the target
  input  exit_req_t              req,
  output logic      [BANK_W-1:0] exit_bank,
  input  position_t              exit_data,

  // Commit snoop, the decoded bank is for the store
  /* verilator lint_off UNUSEDSIGNAL */
  input commit_t commit,
  /* verilator lint_on UNUSEDSIGNAL */

  // Code table query
  output exit_req_t    query,
  input  query_edges_t query_edges,

  // Decoder output stream
  output logic                  m_tvalid,
  output logic [    DATA_W-1:0] m_tdata,
  output logic [OUT_USER_W-1:0] m_tuser,
  output logic                  m_tlast,

  // Per-position counts
  output exit_stats_t stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned BUFFERS     = 2;
  localparam int unsigned HISTORY     = DL - 2;           // t-2 and t-3
  localparam int unsigned GROUP_BITS  = 8;
  localparam int unsigned SUPER_SIZE  = 8;                // groups per partial sum
  localparam int unsigned GROUP_W     = $clog2(GROUP_BITS + 1);
  localparam int unsigned SUPER_W     = $clog2(GROUP_BITS * SUPER_SIZE + 1);
  localparam int unsigned SYN_GROUPS  = M / GROUP_BITS;
  localparam int unsigned SYN_SUPERS  = (SYN_GROUPS + SUPER_SIZE - 1) / SUPER_SIZE;
  localparam int unsigned CORR_GROUPS = COLS * M / GROUP_BITS;
  localparam int unsigned CORR_SUPERS = (CORR_GROUPS + SUPER_SIZE - 1) / SUPER_SIZE;
  localparam int unsigned BEAT_W      = $clog2(BEATS);
  localparam int unsigned HD_SEL_W    = $clog2(HD_BEATS);
  localparam int unsigned PIPE        = 5;                // capture to counts ready
  localparam int unsigned ARM_LEAD    = 3;                // arm at grid cycle P-3

  localparam logic [BEAT_W-1:0] LAST_BEAT    = BEAT_W'(BEATS - 1);
  localparam logic [BEAT_W-1:0] FIRST_TAIL   = BEAT_W'(TAIL_BEAT);
  localparam logic [BEAT_W-1:0] HD_LAST      = BEAT_W'(HD_BEATS - 1);
  localparam logic [BEAT_W-1:0] HD_TAIL_LAST = BEAT_W'(TAIL_BEAT + HD_BEATS - 1);
  // verilog_format: on

  typedef logic [COLS-1:0][M-1:0] hard_t;
  typedef logic [M-1:0] column_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic hard_t signs(input position_t post);
    hard_t result;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        result[c][n] = post[c][n][POST_W-1];
      end
    end
    return result;
  endfunction

  // Pinned information bits of a tail position decide to 0
  function automatic hard_t unpinned(input hard_t value, input logic tail);
    hard_t result;
    result = value;
    if (tail) begin
      result[0] = '0;
    end
    return result;
  endfunction

  // Bit r of the result is bit (r + shift) mod M of the value
  function automatic column_t rotate(input column_t value, input shift_t shift);
    column_t result;
    result = value;
    for (int b = 0; b < SHIFT_W; b++) begin
      if (shift[b]) begin
        result = (result >> (1 << b)) | (result << (M - (1 << b)));
      end
    end
    return result;
  endfunction

  function automatic logic [GROUP_W-1:0] count_group(input logic [GROUP_BITS-1:0] value);
    logic [GROUP_W-1:0] result;
    result = '0;
    for (int n = 0; n < GROUP_BITS; n++) begin
      result = result + GROUP_W'(value[n]);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                        capture;
  logic                                        wr_ptr_q;
  logic                                        rd_ptr_q;
  logic                                        newest_q;
  logic         [    BUFFERS-1:0]              full_q;
  exit_req_t                                   meta_q           [BUFFERS];
  hard_t                                       hard             [BUFFERS];
  hard_t                                       hist_q           [HISTORY];
  hard_t                                       chan_q           [     NB];

  logic         [       PIPE-1:0]              pipe_q;
  exit_req_t                                   newest;
  hard_t                                       newest_hard;
  hard_t                                       older_hard;
  hard_t                                       chan_sign;
  query_edges_t                                edges_q;
  hard_t                                       source           [     DL];
  column_t                                     syndrome;
  column_t                                     syndrome_q;
  logic         [ SYN_GROUPS-1:0][GROUP_W-1:0] syn_group;
  logic         [ SYN_GROUPS-1:0][GROUP_W-1:0] syn_group_q;
  logic         [ SYN_SUPERS-1:0][SUPER_W-1:0] syn_super;
  logic         [ SYN_SUPERS-1:0][SUPER_W-1:0] syn_super_q;
  logic         [    UNSAT_W-1:0]              unsat;
  logic         [    UNSAT_W-1:0]              unsat_q;
  hard_t                                       flipped;
  logic         [CORR_GROUPS-1:0][GROUP_W-1:0] corr_group;
  logic         [CORR_GROUPS-1:0][GROUP_W-1:0] corr_group_q;
  logic         [CORR_SUPERS-1:0][SUPER_W-1:0] corr_super;
  logic         [CORR_SUPERS-1:0][SUPER_W-1:0] corr_super_q;
  logic         [     CORR_W-1:0]              corrected;
  logic         [     CORR_W-1:0]              corrected_q;

  logic                                        arm;
  logic                                        send_active_q;
  logic         [     BEAT_W-1:0]              send_beat_q;
  logic                                        send_buf_q;
  logic                                        send_first_q;
  logic                                        send_last_q;
  logic                                        send_tail_q;
  logic                                        send_cadence_q;
  logic                                        send_flag_q;
  logic         [    UNSAT_W-1:0]              send_unsat_q;
  logic         [     CORR_W-1:0]              send_corrected_q;
  logic                                        release_buf;
  logic                                        emit;
  logic                                        first_beat;
  logic                                        end_beat;
  logic         [     DATA_W-1:0]              beat_data;

  logic                                        tvalid_q;
  logic         [     DATA_W-1:0]              tdata_q;
  logic         [ OUT_USER_W-1:0]              tuser_q;
  logic                                        tlast_q;
  exit_stats_t                                 stats_q;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  assign capture   = req.valid;
  assign exit_bank = req.bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= 1'b0;
      newest_q <= 1'b0;
    end else if (capture) begin
      wr_ptr_q <= !wr_ptr_q;
      newest_q <= wr_ptr_q;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_meta
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q[b] <= '0;
        full_q[b] <= 1'b0;
      end else begin
        if (capture && (wr_ptr_q == 1'(b))) begin
          meta_q[b] <= req;
          full_q[b] <= 1'b1;
        end else if (release_buf && (send_buf_q == 1'(b))) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  // Variant A keeps hard decisions only, variant B the posteriors
  if (VARIANT_A) begin : g_hard_store
    hard_t hard_q[BUFFERS];

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
      always_ff @(posedge clk) begin
        if (capture && (wr_ptr_q == 1'(b))) begin
          hard_q[b] <= unpinned(signs(exit_data), req.tail);
        end
      end

      assign hard[b] = hard_q[b];
    end

    always_comb begin
      column_t info;

      info      = hard_q[send_buf_q][0];
      beat_data = info[send_beat_q[HD_SEL_W-1:0]*HD_W+:HD_W];
      if (send_tail_q) begin
        beat_data = '0;
      end
    end
  end else begin : g_soft_store
    position_t post_q[BUFFERS];

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
      always_ff @(posedge clk) begin
        if (capture && (wr_ptr_q == 1'(b))) begin
          post_q[b] <= exit_data;
        end
      end

      assign hard[b] = unpinned(signs(post_q[b]), meta_q[b].tail);
    end

    always_comb begin
      logic [BEATS*SOFT_W-1:0] flat;

      flat      = post_q[send_buf_q];
      beat_data = flat[send_beat_q*SOFT_W+:SOFT_W];
    end
  end

  // The capture of t overwrites the buffer of t-2, so the decisions of t-2
  // move to the history in the same clock.
  always_ff @(posedge clk) begin
    if (capture) begin
      hist_q[0] <= hard[wr_ptr_q];
      for (int h = 1; h < HISTORY; h++) begin
        hist_q[h] <= hist_q[h-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel signs
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NB; b++) begin : g_chan
    always_ff @(posedge clk) begin
      if (commit.valid && (commit.bank == BANK_W'(b))) begin
        chan_q[b] <= signs(commit.post);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[PIPE-2:0], capture};
    end
  end

  assign newest = meta_q[newest_q];

  // The buffer and the tail flag of the newest capture each steer 512 bits
  // of the counts, so each column and lane run reads its own copy.
  (* keep *)
  logic [COLS-1:0][COPIES-1:0] newest_copy_q;
  (* keep *)
  logic [COPIES-1:0]           newest_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_copy_q <= '0;
      newest_tail_q <= '0;
    end else if (capture) begin
      newest_copy_q <= {(COLS * COPIES){wr_ptr_q}};
      newest_tail_q <= {COPIES{req.tail}};
    end
  end

  // Query held from the clock after a capture to the next capture
  always_comb begin
    query       = newest;
    query.valid = pipe_q[0];
  end

  // The bank of the newest capture is decoded as it is captured, one copy
  // per column and lane run, so the channel-sign read starts from registers.
  (* keep *)
  bank_hot_t chan_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_hot_q <= bank_hot('0);
    end else if (capture) begin
      chan_hot_q <= bank_hot(req.bank);
    end
  end

  always_comb begin
    chan_sign = '0;
    for (int b = 0; b < NB; b++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          if (chan_hot_q[c][n/COPY_LANES][b]) begin
            chan_sign[c][n] = chan_sign[c][n] | chan_q[b][c][n];
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        logic buffer;
        logic pinned;

        buffer            = newest_copy_q[c][n/COPY_LANES];
        pinned            = (c == 0) && newest_tail_q[n/COPY_LANES];
        newest_hard[c][n] = hard[buffer][c][n];
        older_hard[c][n]  = hard[!buffer][c][n];
        flipped[c][n]     = newest_hard[c][n] ^ (chan_sign[c][n] && !pinned);
      end
    end
  end

  // Stage 1: shifts of the row block and corrected-bit groups
  always_comb begin
    logic [COLS*M-1:0] flat;

    flat = flipped;
    for (int g = 0; g < CORR_GROUPS; g++) begin
      corr_group[g] = count_group(flat[g*GROUP_BITS+:GROUP_BITS]);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_q[0]) begin
      edges_q      <= query_edges;
      corr_group_q <= corr_group;
    end
  end

  // Stage 2: syndrome of the exiting row block
  assign source[0] = newest_hard;
  assign source[1] = older_hard;

  for (genvar j = 2; j < DL; j++) begin : g_source
    assign source[j] = hist_q[j-2];
  end

  always_comb begin
    syndrome = '0;
    for (int j = 0; j < DL; j++) begin
      for (int c = 0; c < COLS; c++) begin
        if (edges_q[j][c].present) begin
          syndrome = syndrome ^ rotate(source[j][c], edges_q[j][c].shift);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CORR_SUPERS; s++) begin
      corr_super[s] = '0;
      for (int k = 0; k < SUPER_SIZE; k++) begin
        if (s * SUPER_SIZE + k < CORR_GROUPS) begin
          corr_super[s] = corr_super[s] + SUPER_W'(corr_group_q[s*SUPER_SIZE+k]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_q[1]) begin
      syndrome_q   <= syndrome;
      corr_super_q <= corr_super;
    end
  end

  // Stage 3: syndrome groups and corrected total
  always_comb begin
    for (int g = 0; g < SYN_GROUPS; g++) begin
      syn_group[g] = count_group(syndrome_q[g*GROUP_BITS+:GROUP_BITS]);
    end

    corrected = '0;
    for (int s = 0; s < CORR_SUPERS; s++) begin
      corrected = corrected + CORR_W'(corr_super_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_q[2]) begin
      syn_group_q <= syn_group;
      corrected_q <= corrected;
    end
  end

  // Stage 4: syndrome partial sums
  always_comb begin
    for (int s = 0; s < SYN_SUPERS; s++) begin
      syn_super[s] = '0;
      for (int k = 0; k < SUPER_SIZE; k++) begin
        if (s * SUPER_SIZE + k < SYN_GROUPS) begin
          syn_super[s] = syn_super[s] + SUPER_W'(syn_group_q[s*SUPER_SIZE+k]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_q[3]) begin
      syn_super_q <= syn_super;
    end
  end

  // Stage 5: unsatisfied checks
  always_comb begin
    unsat = '0;
    for (int s = 0; s < SYN_SUPERS; s++) begin
      unsat = unsat + UNSAT_W'(syn_super_q[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_q[4]) begin
      unsat_q <= unsat;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sequencer
  // ---------------------------------------------------------------------------
  // Arm one clock before the load of beat 0, which is due at cycle 0 of the
  // next slot and so is loaded at grid cycle P-2.
  assign arm         = (grid.cycle == (period - P_W'(ARM_LEAD))) && full_q[rd_ptr_q];
  assign release_buf = send_active_q && (send_beat_q == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q         <= 1'b0;
      send_active_q    <= 1'b0;
      send_beat_q      <= '0;
      send_buf_q       <= 1'b0;
      send_first_q     <= 1'b0;
      send_last_q      <= 1'b0;
      send_tail_q      <= 1'b0;
      send_cadence_q   <= 1'b0;
      send_flag_q      <= 1'b0;
      send_unsat_q     <= '0;
      send_corrected_q <= '0;
    end else if (arm) begin
      rd_ptr_q         <= !rd_ptr_q;
      send_active_q    <= 1'b1;
      send_beat_q      <= '0;
      send_buf_q       <= rd_ptr_q;
      send_first_q     <= meta_q[rd_ptr_q].first;
      send_last_q      <= meta_q[rd_ptr_q].last;
      send_tail_q      <= meta_q[rd_ptr_q].tail;
      send_cadence_q   <= meta_q[rd_ptr_q].cadence;
      send_flag_q      <= (unsat_q != '0);
      send_unsat_q     <= unsat_q;
      send_corrected_q <= corrected_q;
    end else if (send_active_q) begin
      send_beat_q <= send_beat_q + BEAT_W'(1);
      if (send_beat_q == LAST_BEAT) begin
        send_active_q <= 1'b0;
      end
    end
  end

  // Beats of this position
  if (VARIANT_A) begin : g_hard_beats
    always_comb begin
      if (send_tail_q) begin
        emit     = send_active_q && (send_beat_q >= FIRST_TAIL) && (send_beat_q <= HD_TAIL_LAST);
        end_beat = (send_beat_q == HD_TAIL_LAST);
      end else begin
        emit     = send_active_q && (send_beat_q <= HD_LAST);
        end_beat = (send_beat_q == HD_LAST);
      end
    end
  end else begin : g_soft_beats
    always_comb begin
      emit     = send_active_q && (!send_tail_q || (send_beat_q >= FIRST_TAIL));
      end_beat = (send_beat_q == LAST_BEAT);
    end
  end

  assign first_beat = (send_beat_q == (send_tail_q ? FIRST_TAIL : '0));

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tuser_q  <= '0;
      tlast_q  <= 1'b0;
      stats_q  <= '0;
    end else begin
      tvalid_q <= emit;
      tlast_q  <= emit && end_beat && send_last_q;
      if (emit) begin
        tuser_q[OUT_SOF]     <= send_first_q && first_beat;
        tuser_q[OUT_TAIL]    <= send_tail_q;
        tuser_q[OUT_UNSAT]   <= send_flag_q;
        tuser_q[OUT_CADENCE] <= send_cadence_q;
      end else begin
        tuser_q <= '0;
      end
      stats_q.valid <= emit && first_beat;
      if (emit && first_beat) begin
        stats_q.unsat_flag <= send_flag_q;
        stats_q.unsat      <= send_unsat_q;
        stats_q.corrected  <= send_corrected_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tdata_q <= beat_data;
    end
  end

  assign m_tvalid = tvalid_q;
  assign m_tdata  = tdata_q;
  assign m_tuser  = tuser_q;
  assign m_tlast  = tlast_q;
  assign stats    = stats_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned SEQ_W = 8;

  logic [SEQ_W-1:0] capture_seq_q;
  logic [SEQ_W-1:0] emit_seq_q;
  logic [SEQ_W-1:0] buf_seq_q      [BUFFERS];
  logic             result_valid_q;
  logic             end_q;
  logic             armed_valid_q;
  logic             armed_ctx_q;
  logic             armed_last_q;
  logic [POS_W-1:0] armed_pos_q;
  logic [ BEAT_W:0] beat_count_q;
  logic [ BEAT_W:0] beat_count;
  logic [ BEAT_W:0] beats_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_seq_q  <= '0;
      emit_seq_q     <= '0;
      result_valid_q <= 1'b0;
      end_q          <= 1'b0;
      armed_valid_q  <= 1'b0;
      armed_ctx_q    <= 1'b0;
      armed_last_q   <= 1'b0;
      armed_pos_q    <= '0;
      beat_count_q   <= '0;
      for (int b = 0; b < BUFFERS; b++) begin
        buf_seq_q[b] <= '0;
      end
    end else begin
      if (capture) begin
        capture_seq_q       <= capture_seq_q + SEQ_W'(1);
        buf_seq_q[wr_ptr_q] <= capture_seq_q;
      end
      if (pipe_q[PIPE-1]) begin
        result_valid_q <= 1'b1;
      end else if (arm) begin
        result_valid_q <= 1'b0;
      end
      if (arm) begin
        emit_seq_q    <= emit_seq_q + SEQ_W'(1);
        armed_valid_q <= 1'b1;
        armed_ctx_q   <= meta_q[rd_ptr_q].ctx;
        armed_last_q  <= meta_q[rd_ptr_q].last;
        armed_pos_q   <= meta_q[rd_ptr_q].pos;
      end
      end_q <= emit && end_beat;
      if (m_tvalid) begin
        beat_count_q <= end_q ? '0 : beat_count;
      end
    end
  end

  assign beat_count = beat_count_q + (BEAT_W + 1)'(1);

  if (VARIANT_A) begin : g_expect_hard
    assign beats_expected = (BEAT_W + 1)'(HD_BEATS);
  end else begin : g_expect_soft
    assign beats_expected = m_tuser[OUT_TAIL] ? (BEAT_W + 1)'(BEATS - TAIL_BEAT) : (BEAT_W + 1)'(BEATS);
  end

  // Checked in reset too, because the sources must hold their valids low
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req.valid && !commit.valid)
  else $error("capture or commit during reset");

  a_capture_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.valid |-> grid.cycle == CYCLE_W'(CAPTURE_X))
  else $error("exit capture at grid cycle %0d", grid.cycle);

  a_capture_bank :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> !$isunknown(
    req.bank
  ) && (int'(req.bank) < NB))
  else $error("exit capture of bank %0d out of range", req.bank);

  a_newest_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (newest_copy_q == {(COLS * COPIES){newest_q}}) && (newest_tail_q == {COPIES{newest.tail}}))
  else $error("copies of the newest buffer or its tail flag differ");

  a_chan_select :
  assert property (@(posedge clk) disable iff (!rst_n) chan_hot_q == bank_hot(newest.bank))
  else $error("channel-sign select unlike bank %0d of the newest capture", newest.bank);

  a_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> !full_q[wr_ptr_q])
  else $error("capture of position %0d overwrites buffer %0d in use", req.pos, wr_ptr_q);

  a_capture_after_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.valid |-> (pipe_q == '0) && !result_valid_q)
  else $error("capture of position %0d before the previous counts were used", req.pos);

  a_capture_emitted :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> ##[1:P_MAX] arm)
  else $error("position %0d captured but not emitted", req.pos);

  a_arm_result :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> result_valid_q)
  else $error("output of position %0d started before its counts", meta_q[rd_ptr_q].pos);

  a_arm_once :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> buf_seq_q[rd_ptr_q] == emit_seq_q)
  else $error("capture %0d emitted in place of capture %0d", buf_seq_q[rd_ptr_q], emit_seq_q);

  a_arm_sender_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm |-> !send_active_q || (send_beat_q == LAST_BEAT))
  else
    $error(
      "output of position %0d started while beat %0d is due", meta_q[rd_ptr_q].pos, send_beat_q
    );

  a_arm_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm && !meta_q[rd_ptr_q].first |->
      armed_valid_q && !armed_last_q && (armed_ctx_q == meta_q[rd_ptr_q].ctx) &&
      (meta_q[rd_ptr_q].pos == armed_pos_q + POS_W'(1)))
  else $error("position %0d emitted after position %0d", meta_q[rd_ptr_q].pos, armed_pos_q);

  a_arm_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm && meta_q[rd_ptr_q].first |-> !armed_valid_q || armed_last_q)
  else $error("frame started after position %0d of an unfinished frame", armed_pos_q);

  a_beats_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !end_q |=> m_tvalid)
  else $error("gap inside the beats of a position");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && end_q |-> beat_count == beats_expected)
  else $error("position sent %0d beats, %0d expected", beat_count, beats_expected);

  a_first_beat_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |->
      grid.cycle == (m_tuser[OUT_TAIL] ? CYCLE_W'(TAIL_BEAT - 1) : period - CYCLE_W'(1)))
  else $error("first output beat at grid cycle %0d", grid.cycle);

  a_stats_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |-> m_tvalid && (beat_count_q == '0))
  else $error("position counts away from the first beat");

  a_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !end_q |=>
      (m_tuser[OUT_USER_W-1:OUT_TAIL] == $past(
    m_tuser[OUT_USER_W-1:OUT_TAIL]
  )) && !m_tuser[OUT_SOF])
  else $error("TUSER changed inside a position");

  a_unsat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |-> (int'(stats.unsat) <= M) && (stats.unsat_flag == (stats.unsat != '0)))
  else $error("unsatisfied count %0d", stats.unsat);

  for (genvar j = 0; j < DL; j++) begin : g_check_edge
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      a_query_present :
      assert property (@(posedge clk) disable iff (!rst_n)
        pipe_q[0] |-> query_edges[j][c].present == (int'(query.pos) >= j))
      else $error("edge %0d/%0d of row block %0d present flag wrong", j, c, query.pos);
    end
  end
`endif

endmodule
