// =============================================================================
// dmg_settle.sv : settled row blocks and the early-stopping skip
// =============================================================================

module dmg_settle
  import dmg_pkg::*;
#(
    parameter type grid_t        = dmg_pkg::grid_t,
    parameter type settle_req_t  = dmg_pkg::settle_req_t,
    parameter type visit_flags_t = dmg_pkg::visit_flags_t
) (
    input logic clk,
    input logic rst_n,

    // Slot grid, W and reconfiguration drops. Only the slot end and the copy
    // of W for the checks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input grid_t           grid,
    input logic  [W_W-1:0] window_w,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            recon_drop,

    // Step formed by the sequencer in this clock
    input settle_req_t [R-1:0] req,

    // Issue register of the code table, in the issue clock
    input logic [R-1:0] visit,
    input logic [R-1:0] skipped,

    // Write-back, D clocks after each visit
    input visit_flags_t [R-1:0] flags,

    // For the request that the code table loads in this clock
    output logic [R-1:0] skip
);

  // The step formed in clock n is loaded by the code table at the end of
  // clock n + 1 and issued in clock n + 2.
  localparam int unsigned LEAD = 2;

  // Visits whose write-back an issue sees while their flags are not known
  localparam int unsigned PENDING_FIRST = D - LEAD;
  localparam int unsigned PENDING_LAST = ES_F - LEAD;

  localparam int unsigned REACH = 3;  // neighbours b - 3 to b + 3
  localparam int unsigned INDEX_W = W_W + 1;

  if (ES_F != D + 1) begin : g_flag_check
    $error("flags must be known one clock after the write-back is visible");
  end

  if ((PENDING_LAST > D) || (PENDING_FIRST < 1)) begin : g_history_check
    $error("the visit history must cover the pending visits of a skip");
  end

  // Index in the window of the clock that holds it, -1 once its row block
  // has left at a slot start
  typedef logic signed [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic   valid;
    logic   first;
    index_t index;
  } step_t;

  typedef struct packed {
    logic   visit;
    logic   blocked;  // a disturb around it became known in flight
    index_t index;
  } visit_t;

  // Operands stay signed, so a row block that has left compares below 0
  localparam logic signed [INDEX_W:0] REACH_UP = (INDEX_W + 1)'(REACH);
  localparam logic signed [INDEX_W:0] REACH_DOWN = -REACH_UP;

  function automatic logic near(input index_t a, input index_t b);
    logic signed [INDEX_W:0] distance;

    distance = (INDEX_W + 1)'(a) - (INDEX_W + 1)'(b);
    return (distance >= REACH_DOWN) && (distance <= REACH_UP);
  endfunction

  function automatic logic bit_at(input logic [W_MAX-1:0] bits, input index_t index);
    logic result;

    result = 1'b0;
    for (int k = 0; k < W_MAX; k++) begin
      if (index == index_t'(k)) begin
        result = bits[k];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Slide
  // ---------------------------------------------------------------------------
  // Every index moves down by one where the next clock is cycle 0. A realign
  // comes without a slot end, but it finds the window empty.
  logic   slide;
  index_t step_down;

  assign slide = grid.last;
  assign step_down = slide ? index_t'(1) : '0;

  // ---------------------------------------------------------------------------
  // Step delay line
  // ---------------------------------------------------------------------------
  // Stage a holds the step formed a clocks ago, stage 0 that of this clock.
  // The skip decision reads stage 1, the issue stage LEAD, and the visit
  // issued s clocks ago takes its index from stage LEAD + s.
  localparam int unsigned AGE_AHEAD = 1;
  localparam int unsigned AGE_ISSUE = LEAD;
  localparam int unsigned AGE_LAST = LEAD + D;

  step_t [R-1:0]             formed;
  step_t [R-1:0][AGE_LAST:0] step;
  step_t [R-1:0][AGE_LAST:1] step_q;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      formed[p].valid = req[p].valid;
      formed[p].first = req[p].first;
      formed[p].index = index_t'(req[p].index);
      step[p][0]      = formed[p];
      for (int a = 1; a <= AGE_LAST; a++) begin
        step[p][a] = step_q[p][a];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        for (int a = 1; a <= AGE_LAST; a++) begin
          step_q[p][a]       <= step[p][a-1];
          step_q[p][a].index <= step[p][a-1].index - step_down;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Visit history
  // ---------------------------------------------------------------------------
  // Stage s holds the visit issued s clocks ago, stage 0 that of this clock.
  // The flags of stage D arrive in this clock and are known in the next.
  visit_t [R-1:0][D:0] history;
  logic   [R-1:0][D:1] visit_q;
  logic   [R-1:0][D:1] blocked_q;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      history[p][0].visit   = visit[p];
      history[p][0].blocked = 1'b0;
      for (int s = 1; s <= D; s++) begin
        history[p][s].visit   = visit_q[p][s];
        history[p][s].blocked = blocked_q[p][s];
      end
      for (int s = 0; s <= D; s++) begin
        history[p][s].index = step[p][AGE_ISSUE+s].index;
      end
    end
  end

  // Flags of row blocks that are still in the window in the next clock
  logic   [R-1:0] live;
  logic   [R-1:0] disturb;
  logic   [R-1:0] clean;
  index_t [R-1:0] target;

  always_comb begin
    for (int q = 0; q < R; q++) begin
      target[q]  = history[q][D].index - step_down;
      live[q]    = flags[q].valid && (target[q] >= 0);
      disturb[q] = live[q] && flags[q].disturb;
      clean[q]   = live[q] && !flags[q].disturb && !history[q][D].blocked;
    end
  end

  // A disturb known in the next clock blocks the gain of every visit in
  // flight around it. At stage D the clear of rule 1 already wins.
  logic [R-1:0][D-1:0] block_hit;
  logic                around;

  always_comb begin
    block_hit = '0;
    around    = 1'b0;
    for (int p = 0; p < R; p++) begin
      for (int s = 0; s < D; s++) begin
        for (int q = 0; q < R; q++) begin
          around = near(history[p][s].index, history[q][D].index);
          if (disturb[q] && history[p][s].visit && around) begin
            block_hit[p][s] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q   <= '0;
      blocked_q <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        for (int s = 1; s <= D; s++) begin
          visit_q[p][s]   <= history[p][s-1].visit;
          blocked_q[p][s] <= history[p][s-1].blocked || block_hit[p][s-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settled bits
  // ---------------------------------------------------------------------------
  // Held by window index of this clock. Indices at W and above stay clear, so
  // the slide shifts a clear bit in for the entering row block.
  logic [W_MAX-1:0] settled_q;
  logic [W_MAX-1:0] settled_base;
  logic [W_MAX-1:0] settled_slid;
  logic [W_MAX-1:0] settled_clear;
  logic [W_MAX-1:0] settled_gain;
  logic [W_MAX-1:0] settled_next;

  // A drop clears the bits one clock later, ahead of the flags that arrive
  logic drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= recon_drop;
    end
  end

  always_comb begin
    settled_base  = drop_q ? '0 : settled_q;
    settled_slid  = slide ? {1'b0, settled_base[W_MAX-1:1]} : settled_base;

    settled_clear = '0;
    settled_gain  = '0;
    for (int k = 0; k < W_MAX; k++) begin
      for (int q = 0; q < R; q++) begin
        if (disturb[q] && near(index_t'(k), target[q])) begin
          settled_clear[k] = 1'b1;
        end
        if (clean[q] && (target[q] == index_t'(k))) begin
          settled_gain[k] = 1'b1;
        end
      end
    end

    settled_next = (settled_slid | settled_gain) & ~settled_clear;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= settled_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Skip
  // ---------------------------------------------------------------------------
  // The skip of the issue two clocks ahead reads the bits after the flags of
  // this clock, and no neighbour may have a visit at stage D - 2 to F - 2.
  logic [R-1:0] pending;
  logic [R-1:0] skip_next;
  logic [R-1:0] skip_q;
  logic         neighbour;

  always_comb begin
    neighbour = 1'b0;
    for (int p = 0; p < R; p++) begin
      pending[p] = 1'b0;
      for (int q = 0; q < R; q++) begin
        for (int s = PENDING_FIRST; s <= PENDING_LAST; s++) begin
          neighbour = near(formed[p].index, history[q][s].index) &&
              (formed[p].index != history[q][s].index);
          if (history[q][s].visit && neighbour) begin
            pending[p] = 1'b1;
          end
        end
      end
      skip_next[p] = formed[p].valid && !pending[p] &&
          bit_at(settled_next, formed[p].index - step_down);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else begin
      skip_q <= skip_next;
    end
  end

  // The skip decided before the clear is withdrawn in the clock of the clear
  assign skip = skip_q & {R{!drop_q}};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  logic [W_MAX-1:0] outside;

  always_comb begin
    for (int k = 0; k < W_MAX; k++) begin
      outside[k] = (W_W'(k) >= window_w);
    end
  end

  a_settled_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (settled_q & outside) == '0)
  else $error("settled bit at or above W %0d: %b", window_w, settled_q);

  a_slide_at_slot_end :
  assert property (@(posedge clk) disable iff (!rst_n) grid.last |=> grid.first)
  else $error("slot end not followed by cycle 0");

  for (genvar p = 0; p < R; p++) begin : g_check
    logic pending_landed;
    logic landed;
    logic skip_bit;

    // Neighbours whose write-back the issue of the next clock sees, with
    // flags not yet known, are one stage older here than at the decision
    always_comb begin
      pending_landed = 1'b0;
      landed         = 1'b0;
      skip_bit       = bit_at(settled_q, step[p][AGE_AHEAD].index);
      for (int q = 0; q < R; q++) begin
        for (int s = PENDING_FIRST + 1; s <= PENDING_LAST + 1; s++) begin
          landed = near(step[p][AGE_AHEAD].index, history[q][s].index) &&
              (step[p][AGE_AHEAD].index != history[q][s].index);
          if (history[q][s].visit && landed) begin
            pending_landed = 1'b1;
          end
        end
      end
    end

    a_flags_of_visit :
    assert property (@(posedge clk) disable iff (!rst_n) flags[p].valid == history[p][D].visit)
    else $error("flags of processor %0d without a visit D clocks earlier", p);

    a_visit_or_skip :
    assert property (@(posedge clk) disable iff (!rst_n) !(visit[p] && skipped[p]))
    else $error("processor %0d issued and skipped at once", p);

    a_skip_request :
    assert property (@(posedge clk) disable iff (!rst_n) skip[p] |-> step[p][AGE_AHEAD].valid)
    else $error("skip of processor %0d without a request", p);

    a_first_never_skipped :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!skip[p] || !step[p][AGE_AHEAD].first) && (!skipped[p] || !step[p][AGE_ISSUE].first))
    else $error("first visit of processor %0d skipped", p);

    a_skip_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      skip[p] |-> (step[p][AGE_AHEAD].index >= 0) && skip_bit)
    else $error("skip of index %0d, whose bit is clear", step[p][AGE_AHEAD].index);

    a_skipped_was_skip :
    assert property (@(posedge clk) disable iff (!rst_n) skipped[p] |-> $past(skip[p]))
    else $error("processor %0d skipped without a skip", p);

    a_skip_not_pending :
    assert property (@(posedge clk) disable iff (!rst_n) skip[p] |-> !pending_landed)
    else
      $error("skip of index %0d while a neighbour's flags are unknown", step[p][AGE_AHEAD].index);

    for (genvar s = 1; s <= D; s++) begin : g_stage
      a_history_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        visit_q[p][s] |->
          (history[p][s].index >= -index_t'(1)) && (history[p][s].index < index_t'(W_MAX)))
      else $error("visit of processor %0d at stage %0d out of range", p, s);
    end
  end

  // A gain needs a live clean visit at that index
  int gained;

  assign gained = $countones(settled_next & ~settled_slid);

  a_gain_from_visit :
  assert property (@(posedge clk) disable iff (!rst_n) gained <= $countones(clean))
  else $error("%0d bits gained from fewer clean flags", gained);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
