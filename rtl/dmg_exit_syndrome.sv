// =============================================================================
// dmg_exit_syndrome.sv : exit capture, hard decisions and position counts
// =============================================================================

module dmg_exit_syndrome
  import dmg_pkg::*;
#(
    parameter  type         exit_req_t    = dmg_pkg::exit_req_t,
    parameter  type         query_edges_t = dmg_pkg::query_edges_t,
    parameter  type         commit_t      = dmg_pkg::commit_t,
    parameter  type         position_t    = dmg_pkg::position_t,
    parameter  type         exit_stats_t  = dmg_pkg::exit_stats_t,
    parameter  type         bank_hot_t    = dmg_pkg::bank_hot_t,
    parameter  bit          VARIANT_A     = 1'b0,
    localparam int unsigned BUFFERS       = 2,
    localparam int unsigned HELD_W        = VARIANT_A ? M : $bits(position_t)
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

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

    // Held positions, valid while the buffer is full or being captured
    output exit_req_t   [BUFFERS-1:0]             held,
    output logic        [BUFFERS-1:0][HELD_W-1:0] held_data,
    input  logic        [BUFFERS-1:0]             free,
    output exit_stats_t [BUFFERS-1:0]             counts,

    // UNSAT flag of each buffer as the next clock holds it
    output logic [BUFFERS-1:0] unsat_next
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned HISTORY     = DL - 2;           // t-2 and t-3 at J_MAX
  localparam int unsigned GROUP_BITS  = 8;
  localparam int unsigned GROUP_W     = $clog2(GROUP_BITS + 1);
  localparam int unsigned SYN_GROUPS  = M / GROUP_BITS;
  localparam int unsigned CORR_GROUPS = COLS * M / GROUP_BITS;
  localparam int unsigned PIPE        = 2;                // capture to counts in the buffer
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

  function automatic qsn_amount_t [DL-1:0][COLS-1:0][COPIES-1:0] amounts_of(
      input query_edges_t edges, input quarter_t quarter);
    qsn_amount_t [DL-1:0][COLS-1:0][COPIES-1:0] result;
    for (int j = 0; j < DL; j++) begin
      for (int c = 0; c < COLS; c++) begin
        result[j][c] = {COPIES{qsn_amount(edges[j][c].shift, quarter, 1'b0)}};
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
  logic                                        newest_q;
  logic         [    BUFFERS-1:0]              full_q;
  exit_req_t                                   meta_q       [BUFFERS];
  hard_t                                       hard         [BUFFERS];
  hard_t                                       hist_q       [HISTORY];
  hard_t                                       chan_q       [     NB];

  logic         [       PIPE-1:0]              pipe_q;
  exit_stats_t  [    BUFFERS-1:0]              counts_q;
  hard_t                                       newest_hard;
  hard_t                                       older_hard;
  hard_t                                       chan_sign;
  query_edges_t                                edges_q;
  quarter_t                                    quarter_q;
  column_t                                     lane_on_q;
  column_t                                     parity_on_q;
  hard_t                                       source       [     DL];
  column_t                                     rotated      [     DL] [COLS];
  column_t                                     syndrome;
  column_t                                     syndrome_q;
  logic         [ SYN_GROUPS-1:0][GROUP_W-1:0] syn_group;
  logic         [    UNSAT_W-1:0]              unsat;
  hard_t                                       flipped;
  logic         [CORR_GROUPS-1:0][GROUP_W-1:0] corr_group;
  logic         [CORR_GROUPS-1:0][GROUP_W-1:0] corr_group_q;
  logic         [     CORR_W-1:0]              corrected;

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
        end else if (free[b]) begin
          full_q[b] <= 1'b0;
        end
      end
    end

    // At P = 8 the formatter arms in the clock of the capture, so the request
    // is passed on before it reaches the buffer.
    always_comb begin
      if (capture && (wr_ptr_q == 1'(b))) begin
        held[b] = req;
      end else begin
        held[b]       = meta_q[b];
        held[b].valid = full_q[b];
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

      assign hard[b]      = hard_q[b];
      assign held_data[b] = hard_q[b][0];
    end
  end else begin : g_soft_store
    position_t post_q[BUFFERS];

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
      always_ff @(posedge clk) begin
        if (capture && (wr_ptr_q == 1'(b))) begin
          post_q[b] <= exit_data;
        end
      end

      assign hard[b]      = unpinned(signs(post_q[b]), meta_q[b].tail);
      assign held_data[b] = post_q[b];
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
  // Row block query
  // ---------------------------------------------------------------------------
  // The code table answers from registers in the clock of the capture, so
  // the shifts of row block t are held with its decisions.
  assign query = req;

  always_ff @(posedge clk) begin
    if (capture) begin
      edges_q   <= query_edges;
      quarter_q <= req.quarter;
    end
  end

  // Each rotation takes its amounts, Z - shift among them, from registers
  // of its own for every run of lanes, because the rotation, the sum and the
  // group counts fill the next clock.
  (* keep *)
  qsn_amount_t [DL-1:0][COLS-1:0][COPIES-1:0] amount_copy_q;

  always_ff @(posedge clk) begin
    if (capture) begin
      amount_copy_q <= amounts_of(query_edges, req.quarter);
    end
  end

  // Lanes Z and above of the newest row block
  logic [QUARTERS-1:0] capture_quarters;

  assign capture_quarters = quarter_mask(req.quarter);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_on_q <= '0;
    end else if (capture) begin
      for (int n = 0; n < M; n++) begin
        lane_on_q[n] <= capture_quarters[n/QUARTER];
      end
    end
  end

  // Parity lanes of the sent beats, the punctured ones are not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_on_q <= '0;
    end else if (capture) begin
      for (int n = 0; n < M; n++) begin
        parity_on_q[n] <= req.sent[n/LANES];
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

  // The buffer and the tail flag of the newest capture each steer 512 bits
  // of the counts, so each column and lane run reads its own copy.
  (* keep *)
  logic [  COLS-1:0][COPIES-1:0] newest_copy_q;
  (* keep *)
  logic [COPIES-1:0]             newest_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_copy_q <= '0;
      newest_tail_q <= '0;
    end else if (capture) begin
      newest_copy_q <= {(COLS * COPIES) {wr_ptr_q}};
      newest_tail_q <= {COPIES{req.tail}};
    end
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
        logic counted;

        buffer            = newest_copy_q[c][n/COPY_LANES];
        pinned            = (c == 0) && newest_tail_q[n/COPY_LANES];
        counted           = lane_on_q[n] && ((c == 0) || parity_on_q[n]);
        newest_hard[c][n] = hard[buffer][c][n];
        older_hard[c][n]  = hard[!buffer][c][n];
        flipped[c][n]     = (newest_hard[c][n] ^ (chan_sign[c][n] && !pinned)) && counted;
      end
    end
  end

  // Stage 1: syndrome of the exiting row block below Z and corrected-bit groups
  assign source[0] = newest_hard;
  assign source[1] = older_hard;

  for (genvar j = 2; j < DL; j++) begin : g_source
    assign source[j] = hist_q[j-2];
  end

  for (genvar j = 0; j < DL; j++) begin : g_edge
    for (genvar c = 0; c < COLS; c++) begin : g_col
      shift_t [COPIES-1:0]          up;
      shift_t [COPIES-1:0]          down;
      logic   [COPIES-1:0][Z_W-1:0] split;

      for (genvar n = 0; n < COPIES; n++) begin : g_copy
        assign up[n]    = amount_copy_q[j][c][n].up;
        assign down[n]  = amount_copy_q[j][c][n].down;
        assign split[n] = amount_copy_q[j][c][n].split;
      end

      dmg_qsn_network #(
          .LANES (M),
          .LANE_W(1),
          .COPIES(COPIES)
      ) u_rotate (
          .up      (up),
          .down    (down),
          .split   (split),
          .data_in (source[j][c]),
          .data_out(rotated[j][c])
      );
    end
  end

  always_comb begin
    syndrome = '0;
    for (int j = 0; j < DL; j++) begin
      for (int c = 0; c < COLS; c++) begin
        if (edges_q[j][c].present) begin
          syndrome = syndrome ^ rotated[j][c];
        end
      end
    end
  end

  always_comb begin
    logic [COLS*M-1:0] flat;

    flat = flipped;
    for (int g = 0; g < CORR_GROUPS; g++) begin
      corr_group[g] = count_group(flat[g*GROUP_BITS+:GROUP_BITS]);
    end
  end

  // Checks Z and above are dropped here, where the count has no slack to give
  always_ff @(posedge clk) begin
    if (pipe_q[0]) begin
      syndrome_q   <= syndrome & lane_on_q;
      corr_group_q <= corr_group;
    end
  end

  // Stage 2: unsatisfied checks and corrected total
  always_comb begin
    for (int g = 0; g < SYN_GROUPS; g++) begin
      syn_group[g] = count_group(syndrome_q[g*GROUP_BITS+:GROUP_BITS]);
    end

    unsat = '0;
    for (int g = 0; g < SYN_GROUPS; g++) begin
      unsat = unsat + UNSAT_W'(syn_group[g]);
    end

    corrected = '0;
    for (int g = 0; g < CORR_GROUPS; g++) begin
      corrected = corrected + CORR_W'(corr_group_q[g]);
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  // Each buffer keeps the counts of its position until its next capture
  for (genvar b = 0; b < BUFFERS; b++) begin : g_counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counts_q[b] <= '0;
      end else if (capture && (wr_ptr_q == 1'(b))) begin
        counts_q[b].valid <= 1'b0;
      end else if (pipe_q[PIPE-1] && (newest_q == 1'(b))) begin
        counts_q[b].valid      <= 1'b1;
        counts_q[b].unsat_flag <= (syndrome_q != '0);
        counts_q[b].unsat      <= unsat;
        counts_q[b].corrected  <= corrected;
      end
    end
  end

  assign counts = counts_q;

  // The formatter registers the UNSAT bit of a beat with the beat, which at
  // P = 8 is the clock that writes the counts, so the flag is also given as
  // the buffer will hold it.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_unsat_next
    always_comb begin
      unsat_next[b] = counts_q[b].unsat_flag;
      if (!(capture && (wr_ptr_q == 1'(b))) && pipe_q[PIPE-1] && (newest_q == 1'(b))) begin
        unsat_next[b] = (syndrome_q != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  bank_hot_t                                   chan_hot_want;
  int                                          lanes_on;
  logic        [Z_W-1:0]                       size_q;
  logic                                        bank_ok;
  column_t                                     parity_want;
  punct_t                                      sent_below;
  logic                                        sent_ok;

  qsn_amount_t [ DL-1:0][COLS-1:0][COPIES-1:0] amounts_want;

  always_comb begin
    chan_hot_want = bank_hot(meta_q[newest_q].bank);
    lanes_on      = $countones(lane_on_q);
    size_q        = size_of(quarter_q);
    bank_ok       = !$isunknown(req.bank) && (int'(req.bank) < NB);
    amounts_want  = amounts_of(edges_q, quarter_q);
    for (int n = 0; n < M; n++) begin
      parity_want[n] = meta_q[newest_q].sent[n/LANES];
    end
    sent_below = sent_parity('0, req.quarter);
    sent_ok = !$isunknown(req.sent) && (req.sent != '0) && ((req.sent & ~sent_below) == '0);
  end

  // Checked in reset too, because the sources must hold their valids low
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req.valid && !commit.valid)
  else $error("capture or commit during reset");

  // Section 13.2, at least one parity beat and none at or above 2Q
  a_capture_sent :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> sent_ok)
  else $error("position %0d sends parity beats %b at quarter %0d", req.pos, req.sent, req.quarter);

  a_parity_mask :
  assert property (@(posedge clk) disable iff (!rst_n) (pipe_q != '0) |-> parity_on_q == parity_want)
  else $error("parity lane mask unlike the sent beats of the newest capture");

  a_capture_bank :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> bank_ok)
  else $error("exit capture of bank %0d out of range", req.bank);

  a_newest_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (newest_copy_q == {(COLS * COPIES){newest_q}}) && (newest_tail_q == {COPIES{meta_q[newest_q].tail}}))
  else $error("copies of the newest buffer or its tail flag differ");

  a_chan_select :
  assert property (@(posedge clk) disable iff (!rst_n) chan_hot_q == chan_hot_want)
  else $error("channel-sign select unlike bank %0d of the newest capture", meta_q[newest_q].bank);

  a_lane_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_q != '0) |-> (quarter_q == meta_q[newest_q].quarter) && (lanes_on == int'(size_q)))
  else $error("lane mask unlike Z of the newest capture");

  a_shift_copies :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_q[0] |-> (amount_copy_q == amounts_want))
  else $error("rotation amounts unlike the row-block shifts and Z");

  a_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> !full_q[wr_ptr_q])
  else $error("capture of position %0d overwrites buffer %0d in use", req.pos, wr_ptr_q);

  a_capture_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> (pipe_q == '0))
  else $error("capture of position %0d before the previous counts were ready", req.pos);

  // A buffer is freed at the end of the beats of its slot, P - X + 15
  // cycles after the capture at most
  for (genvar b = 0; b < BUFFERS; b++) begin : g_check_buffer
    a_capture_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
      req.valid && (wr_ptr_q == 1'(b)) |-> ##[1:P_MAX+BEATS] free[b])
    else $error("position %0d captured in buffer %0d but not emitted", req.pos, b);
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_check_unsat
    a_unsat_next :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> counts_q[b].unsat_flag == $past(
        unsat_next[b]
    ))
    else $error("UNSAT flag of buffer %0d unlike the value given a clock ahead", b);
  end

  a_free_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free) && ((free & ~full_q) == '0))
  else $error("free %b of an empty buffer, full %b", free, full_q);

  // The rotation modulo Z needs every shift in use below Z
  for (genvar j = 0; j < DL; j++) begin : g_check_edge
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      a_shift_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        pipe_q[0] && edges_q[j][c].present |-> (Z_W'(edges_q[j][c].shift) < size_q))
      else $error("shift %0d of edge %0d/%0d not below Z", edges_q[j][c].shift, j, c);

      // The query carries no J, so an offset of J_MIN or more is checked only
      // for its order. The code table checks the flags against the J of the
      // context.
      if (j < J_MIN) begin : g_always
        a_query_present :
        assert property (@(posedge clk) disable iff (!rst_n)
          query.valid |-> query_edges[j][c].present == (int'(query.pos) >= j))
        else $error("edge %0d/%0d of row block %0d present flag wrong", j, c, query.pos);
      end else begin : g_by_j
        a_query_present :
        assert property (@(posedge clk) disable iff (!rst_n)
          query.valid |->
            (!query_edges[j][c].present || ((int'(query.pos) >= j) &&
                                            query_edges[j-1][c].present)) &&
            (query_edges[j][c].present == query_edges[j][0].present))
        else $error("edge %0d/%0d of row block %0d present flag wrong", j, c, query.pos);
      end
    end
  end
`endif

endmodule
