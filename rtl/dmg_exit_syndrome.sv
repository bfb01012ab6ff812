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

    // Held positions, valid while the buffer is full
    output exit_req_t   [BUFFERS-1:0]             held,
    output logic        [BUFFERS-1:0][HELD_W-1:0] held_data,
    input  logic        [BUFFERS-1:0]             take,
    input  logic        [BUFFERS-1:0]             free,
    output exit_stats_t                           counts
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned HISTORY     = DL - 2;           // t-2 and t-3 at J_MAX
  localparam int unsigned GROUP_BITS  = 8;
  localparam int unsigned SUPER_SIZE  = 8;                // groups per partial sum
  localparam int unsigned GROUP_W     = $clog2(GROUP_BITS + 1);
  localparam int unsigned SUPER_W     = $clog2(GROUP_BITS * SUPER_SIZE + 1);
  localparam int unsigned SYN_GROUPS  = M / GROUP_BITS;
  localparam int unsigned SYN_SUPERS  = (SYN_GROUPS + SUPER_SIZE - 1) / SUPER_SIZE;
  localparam int unsigned CORR_GROUPS = COLS * M / GROUP_BITS;
  localparam int unsigned CORR_SUPERS = (CORR_GROUPS + SUPER_SIZE - 1) / SUPER_SIZE;
  localparam int unsigned PIPE        = 5;                // capture to counts ready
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
  logic                                        newest_q;
  logic         [    BUFFERS-1:0]              full_q;
  exit_req_t                                   meta_q         [BUFFERS];
  hard_t                                       hard           [BUFFERS];
  hard_t                                       hist_q         [HISTORY];
  hard_t                                       chan_q         [     NB];

  logic         [       PIPE-1:0]              pipe_q;
  logic                                        result_valid_q;
  exit_req_t                                   newest;
  hard_t                                       newest_hard;
  hard_t                                       older_hard;
  hard_t                                       chan_sign;
  query_edges_t                                edges_q;
  hard_t                                       source         [     DL];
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

    always_comb begin
      held[b]       = meta_q[b];
      held[b].valid = full_q[b];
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
  // Counts
  // ---------------------------------------------------------------------------
  // Held from the last stage until the formatter takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (pipe_q[PIPE-1]) begin
      result_valid_q <= 1'b1;
    end else if (take != '0) begin
      result_valid_q <= 1'b0;
    end
  end

  always_comb begin
    counts.valid      = result_valid_q;
    counts.unsat_flag = (unsat_q != '0);
    counts.unsat      = unsat_q;
    counts.corrected  = corrected_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned SEQ_W = 8;

  logic [SEQ_W-1:0] capture_seq_q;
  logic [SEQ_W-1:0] take_seq_q;
  logic [SEQ_W-1:0] buf_seq_q     [BUFFERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_seq_q <= '0;
      take_seq_q    <= '0;
      for (int b = 0; b < BUFFERS; b++) begin
        buf_seq_q[b] <= '0;
      end
    end else begin
      if (capture) begin
        capture_seq_q       <= capture_seq_q + SEQ_W'(1);
        buf_seq_q[wr_ptr_q] <= capture_seq_q;
      end
      if (take != '0) begin
        take_seq_q <= take_seq_q + SEQ_W'(1);
      end
    end
  end

  // Checked in reset too, because the sources must hold their valids low
  a_no_input_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req.valid && !commit.valid)
  else $error("capture or commit during reset");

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

  a_capture_taken :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> ##[1:P_MAX] (take != '0))
  else $error("position %0d captured but not emitted", req.pos);

  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take) && $onehot0(free))
  else $error("take %b or free %b names both buffers", take, free);

  a_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) ((take | free) & ~full_q) == '0)
  else $error("take %b or free %b of an empty buffer, full %b", take, free, full_q);

  // With two buffers the upper bit of a one-hot take is its index
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take != '0) |-> buf_seq_q[take[1]] == take_seq_q)
  else $error("capture %0d emitted in place of capture %0d", buf_seq_q[take[1]], take_seq_q);

  // The query carries no J, so an offset of J_MIN or more is checked only for
  // its order. The code table checks the flags against the J of the context.
  for (genvar j = 0; j < DL; j++) begin : g_check_edge
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      if (j < J_MIN) begin : g_always
        a_query_present :
        assert property (@(posedge clk) disable iff (!rst_n)
          pipe_q[0] |-> query_edges[j][c].present == (int'(query.pos) >= j))
        else $error("edge %0d/%0d of row block %0d present flag wrong", j, c, query.pos);
      end else begin : g_by_j
        a_query_present :
        assert property (@(posedge clk) disable iff (!rst_n)
          pipe_q[0] |->
            (!query_edges[j][c].present || ((int'(query.pos) >= j) &&
                                            query_edges[j-1][c].present)) &&
            (query_edges[j][c].present == query_edges[j][0].present))
        else $error("edge %0d/%0d of row block %0d present flag wrong", j, c, query.pos);
      end
    end
  end
`endif

endmodule
