// =============================================================================
// dmg_delta_writeback.sv : saturating delta add into the LLR store
// =============================================================================

module dmg_delta_writeback
  import dmg_pkg::*;
#(
    parameter type issue_t     = dmg_pkg::issue_t,
    parameter type wb_req_t    = dmg_pkg::wb_req_t,
    parameter type group_sel_t = dmg_pkg::group_sel_t,
    parameter type group_hot_t = dmg_pkg::group_hot_t
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Issues of one step and their requests D - 1 cycles later
    input issue_t  [R-1:0] issue,
    input wb_req_t [R-1:0] req,

    // Store read-modify-write, one port for each processor
    output group_sel_t [R-1:0]                              wb_sel,
    output group_hot_t [R-1:0]                              wb_hot,
    input  post_t      [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_data,
    output logic       [R-1:0][GROUPS-1:0][COLS-1:0]        wb_we,
    output group_hot_t [R-1:0]                              wb_enable,
    output post_t      [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata,

    // Early-stopping flags of the visits that landed in the last clock
    output visit_flags_t [R-1:0] flags
);

  localparam int unsigned SUM_W = POST_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_CEILING = SUM_W'(POST_MAX + 1);
  localparam logic signed [SUM_W-1:0] SUM_FLOOR = -SUM_CEILING;

  // The range is symmetric, so -128 saturates to -127 as well. Both adds
  // return once at the end, because the coverage tool counts no arm that
  // returns early.
  function automatic post_t saturate(input post_t post, input delta_t delta);
    logic signed [SUM_W-1:0] sum;
    post_t                   result;
    sum = SUM_W'(post) + SUM_W'(delta);
    if (sum >= SUM_CEILING) begin
      result = post_t'(POST_MAX);
    end else if (sum <= SUM_FLOOR) begin
      result = post_t'(-POST_MAX);
    end else begin
      result = post_t'(sum);
    end
    return result;
  endfunction

  // sat(sat(λ + δ0) + δ1) in about one adder of depth. The three-term sum is
  // formed beside λ + δ0, whose saturation then picks ±127 + δ1 in its place,
  // and those two need δ1 alone.
  function automatic post_t saturate_pair(input post_t post, input delta_t first,
                                          input delta_t second);
    logic signed [SUM_W-1:0] sum;
    logic signed [  SUM_W:0] total;
    post_t                   result;
    sum   = SUM_W'(post) + SUM_W'(first);
    total = (SUM_W + 1)'(post) + (SUM_W + 1)'(first) + (SUM_W + 1)'(second);
    if (sum >= SUM_CEILING) begin
      result = (second >= 0) ? post_t'(POST_MAX) : post_t'(POST_MAX + int'(second));
    end else if (sum <= SUM_FLOOR) begin
      result = (second <= 0) ? post_t'(-POST_MAX) : post_t'(-POST_MAX + int'(second));
    end else if (total >= (SUM_W + 1)'(SUM_CEILING)) begin
      result = post_t'(POST_MAX);
    end else if (total <= (SUM_W + 1)'(SUM_FLOOR)) begin
      result = post_t'(-POST_MAX);
    end else begin
      result = post_t'(total);
    end
    return result;
  endfunction

  // Bit 7 of each saturated result is the sign of the sum before saturation,
  // also for a pair, because no delta reaches back across zero from ±127.
  // The sums are written as in the adds above so that synthesis shares them.
  function automatic logic negative_sum(input post_t post, input delta_t delta);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(post) + SUM_W'(delta);
    return sum[SUM_W-1];
  endfunction

  function automatic logic negative_pair(input post_t post, input delta_t first,
                                         input delta_t second);
    logic signed [SUM_W:0] total;
    total = (SUM_W + 1)'(post) + (SUM_W + 1)'(first) + (SUM_W + 1)'(second);
    return total[SUM_W];
  endfunction

  // A saturated result is 0 exactly when the sum before saturation is 0, for
  // a pair too, because ±127 + δ1 never reaches 0. A sum a + b is 0 exactly
  // when a ^ b equals a | b shifted up by one bit, so the test needs no carry
  // chain and is shorter than the sign. Three terms pass a carry-save stage
  // first.
  function automatic logic zero_sum(input post_t post, input delta_t delta);
    logic [SUM_W-1:0] left;
    logic [SUM_W-1:0] right;
    logic [SUM_W-2:0] either;
    left   = SUM_W'(post);
    right  = SUM_W'(delta);
    either = left[SUM_W-2:0] | right[SUM_W-2:0];
    return (left ^ right) == {either, 1'b0};
  endfunction

  function automatic logic zero_pair(input post_t post, input delta_t first, input delta_t second);
    logic [SUM_W-1:0] a;
    logic [SUM_W-1:0] b;
    logic [SUM_W-1:0] d;
    logic [  SUM_W:0] partial;
    logic [  SUM_W:0] carry_up;
    logic [SUM_W-1:0] either;
    a        = SUM_W'(post);
    b        = SUM_W'(first);
    d        = SUM_W'(second);
    partial  = {a[SUM_W-1], a} ^ {b[SUM_W-1], b} ^ {d[SUM_W-1], d};
    carry_up = {(a & b) | (a & d) | (b & d), 1'b0};
    either   = partial[SUM_W-1:0] | carry_up[SUM_W-1:0];
    return (partial ^ carry_up) == {either, 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Write plan
  // ---------------------------------------------------------------------------
  // Every enable and data select of a step is known at its issue. They are
  // decided there and carried to the write-back in registers, so the store
  // enables start from flops and not from a compare of the two requests.
  localparam int unsigned PLAN_LAG = D - 1;

  typedef logic [GROUPS-1:0][COLS-1:0] edge_mask_t;
  typedef logic [GROUPS-1:0][COLS-1:0][COPIES-1:0] edge_copies_t;

  typedef struct packed {
    group_sel_t [R-1:0] sel;
    edge_mask_t [R-1:0] port_we;
  } plan_t;

  typedef struct packed {
    edge_mask_t [R-1:0] port_we;     // edges that each port writes
    edge_mask_t         second_add;  // edges of a shared bank that add δ1 on port 0
  } pair_order_t;

  // A bank that both row blocks write takes the pair through port 0, the
  // delta of processor 0, the older row block, first. A select of an idle
  // processor may be stale, so only the write masks decide whether a bank is
  // shared. The plan takes this at the issue and the checks again from the
  // requests of the write-back cycle.
  function automatic pair_order_t pair_order(input group_sel_t [R-1:0] sel,
                                             input edge_mask_t [R-1:0] issue_we);
    pair_order_t              order;
    edge_mask_t  [     R-1:0] issue_port_we;
    edge_mask_t               second_add;
    logic        [GROUPS-1:0] shared;

    issue_port_we = issue_we;
    second_add    = '0;
    for (int p = 1; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        shared[k] = (sel[0][k] == sel[p][k]) && (issue_we[0][k] != '0) && (issue_we[p][k] != '0);
        for (int c = 0; c < COLS; c++) begin
          second_add[k][c]       = shared[k] && issue_we[p][k][c];
          issue_port_we[0][k][c] = issue_we[0][k][c] || second_add[k][c];
          issue_port_we[p][k][c] = issue_we[p][k][c] && !shared[k];
        end
      end
    end
    order.port_we    = issue_port_we;
    order.second_add = second_add;
    return order;
  endfunction

  // Edges that each row block writes, present and not pinned, and the port
  // that writes each of them in the pair order
  edge_mask_t  [R-1:0] issue_writes;
  group_sel_t  [R-1:0] issue_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  pair_order_t         issue_order;  // no shared bank with one processor
  /* verilator lint_on UNUSEDSIGNAL */
  plan_t               issue_plan;

  always_comb begin
    foreach (issue_writes[p, k, c]) begin
      issue_writes[p][k][c] = issue[p].valid && issue[p].edges[k][c].present &&
                          !issue[p].edges[k][c].pinned;
    end
    for (int p = 0; p < R; p++) begin
      issue_sel[p] = issue[p].sel;
    end
    issue_order        = pair_order(issue_sel, issue_writes);
    issue_plan.sel     = issue_sel;
    issue_plan.port_we = issue_order.port_we;
  end

  // Visit valids of each processor, reset with the row processors so that no
  // plan outlives its issue. Entry d is the step issued d + 1 clocks earlier,
  // so entry PLAN_LAG - 1 is the step that lands and entry PLAN_LAG the one
  // that landed.
  logic  [       R-1:0]        issue_valid;
  logic                        issue_step;
  logic  [  PLAN_LAG:0][R-1:0] visit_q;
  logic  [  PLAN_LAG:0]        step_valid;
  logic                        plan_valid;
  plan_t [PLAN_LAG-2:0]        plan_q;
  plan_t                       plan_due;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      issue_valid[p] = issue[p].valid;
    end
    issue_step = issue_valid != '0;
    for (int d = 0; d <= PLAN_LAG; d++) begin
      step_valid[d] = visit_q[d] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q <= '0;
    end else begin
      visit_q <= {visit_q[PLAN_LAG-1:0], issue_valid};
    end
  end

  // The plan moves only with a step, so it holds through bubbles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q <= '0;
    end else begin
      if (issue_step) begin
        plan_q[0] <= issue_plan;
      end
      for (int d = 1; d < PLAN_LAG - 1; d++) begin
        if (step_valid[d-1]) begin
          plan_q[d] <= plan_q[d-1];
        end
      end
    end
  end

  assign plan_due   = plan_q[PLAN_LAG-2];
  assign plan_valid = step_valid[PLAN_LAG-2];

  // The last register holds the enables decoded to banks, one copy for each
  // column and lane run, so a bank enable of the store is a flop.
  group_hot_t [R-1:0] enable_next;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      enable_next[p] = group_hot(plan_due.sel[p]);
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          if (!plan_valid || !plan_due.port_we[p][k][c]) begin
            enable_next[p][k][c] = '0;
          end
        end
      end
    end
  end

  // The store enables clear in a bubble, where a held enable would write
  // again, and stay at zero while the datapath idles. Synthesis would join
  // the equal copies, keep holds them apart.
  (* keep *)
  group_hot_t [R-1:0] enable_q;
  edge_mask_t [R-1:0] we_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      we_q     <= '0;
    end else begin
      enable_q <= enable_next;
      we_q     <= plan_valid ? plan_due.port_we : '0;
    end
  end

  assign wb_enable = enable_q;
  assign wb_we     = we_q;

  for (genvar p = 0; p < R; p++) begin : g_select
    assign wb_sel[p] = req[p].sel;
    assign wb_hot[p] = req[p].hot;
  end

  // ---------------------------------------------------------------------------
  // Pair order and saturating add
  // ---------------------------------------------------------------------------
  // Sign and zero of every written lane, and by mask run the port writes and
  // the row-block writes that change a lane below Z
  typedef logic [GROUPS-1:0][COLS-1:0][MASK_RUNS-1:0] run_flags_t;

  logic       [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] written_negative;
  logic       [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] written_zero;
  run_flags_t [R-1:0]                              port_changed;
  run_flags_t [R-1:0]                              changed_next;

  if (R == 1) begin : g_single
    always_comb begin
      foreach (wb_wdata[p, k, c, n]) begin
        wb_wdata[p][k][c][n]         = saturate(wb_data[p][k][c][n], req[p].delta[k][c][n]);
        written_negative[p][k][c][n] = negative_sum(wb_data[p][k][c][n], req[p].delta[k][c][n]);
        written_zero[p][k][c][n]     = zero_sum(wb_data[p][k][c][n], req[p].delta[k][c][n]);
      end
    end

    always_comb begin
      foreach (changed_next[p, k, c, n]) begin
        changed_next[p][k][c][n] = port_changed[p][k][c][n] && we_q[p][k][c];
      end
    end
  end else begin : g_pair
    // Data selects of port 0 beside the plan, the last register a copy for
    // each lane run
    edge_mask_t   [PLAN_LAG-2:0] first_line;
    edge_mask_t   [PLAN_LAG-2:0] second_line;
    (* keep *)
    edge_copies_t                first_q;
    (* keep *)
    edge_copies_t                second_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_line  <= '0;
        second_line <= '0;
        first_q     <= '0;
        second_q    <= '0;
      end else begin
        if (issue_step) begin
          first_line[0]  <= issue_writes[0];
          second_line[0] <= issue_order.second_add;
        end
        for (int d = 1; d < PLAN_LAG - 1; d++) begin
          if (step_valid[d-1]) begin
            first_line[d]  <= first_line[d-1];
            second_line[d] <= second_line[d-1];
          end
        end
        for (int k = 0; k < GROUPS; k++) begin
          for (int c = 0; c < COLS; c++) begin
            if (plan_valid) begin
              first_q[k][c]  <= {COPIES{first_line[PLAN_LAG-2][k][c]}};
              second_q[k][c] <= {COPIES{second_line[PLAN_LAG-2][k][c]}};
            end
          end
        end
      end
    end

    // Port 0 may write a column of a shared bank that only processor 1
    // writes, so a delta that is not written enters as zero.
    always_comb begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int n = 0; n < M; n++) begin
            delta_t first;
            delta_t second;

            first = first_q[k][c][n/COPY_LANES] ? req[0].delta[k][c][n] : '0;
            second = second_q[k][c][n/COPY_LANES] ? req[1].delta[k][c][n] : '0;
            wb_wdata[0][k][c][n] = saturate_pair(wb_data[0][k][c][n], first, second);
            wb_wdata[1][k][c][n] = saturate(wb_data[1][k][c][n], req[1].delta[k][c][n]);
            written_negative[0][k][c][n] = negative_pair(wb_data[0][k][c][n], first, second);
            written_negative[1][k][c][n] = negative_sum(wb_data[1][k][c][n], req[1].delta[k][c][n]);
            written_zero[0][k][c][n] = zero_pair(wb_data[0][k][c][n], first, second);
            written_zero[1][k][c][n] = zero_sum(wb_data[1][k][c][n], req[1].delta[k][c][n]);
          end
        end
      end
    end

    // Port 0 carries the writes of processor 0 and those of processor 1 into
    // a shared bank, and a shared posterior counts for both.
    always_comb begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int n = 0; n < MASK_RUNS; n++) begin
            changed_next[0][k][c][n] = port_changed[0][k][c][n] &&
                first_q[k][c][n*MASK_LANES/COPY_LANES];
            changed_next[1][k][c][n] = (port_changed[1][k][c][n] && we_q[1][k][c]) ||
                (port_changed[0][k][c][n] && second_q[k][c][n*MASK_LANES/COPY_LANES]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Visit flags
  // ---------------------------------------------------------------------------
  // A lane of a port write changes when its sign flips or it is written as 0.
  // The lanes below Z are joined by mask run into flops at the write, and to
  // one bit for each processor in the clock after it.
  logic         land_valid;
  logic [R-1:0] read_next;

  assign land_valid = step_valid[PLAN_LAG-1];

  always_comb begin
    for (int p = 0; p < R; p++) begin
      logic [QUARTERS-1:0] used;

      used         = quarter_mask(req[p].quarter);
      read_next[p] = req[p].read_unsat;
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int n = 0; n < MASK_RUNS; n++) begin
            logic [MASK_LANES-1:0] flips;
            logic [MASK_LANES-1:0] zeros;

            for (int l = 0; l < MASK_LANES; l++) begin
              flips[l] = written_negative[p][k][c][n*MASK_LANES+l] ^
                  wb_data[p][k][c][n*MASK_LANES+l][POST_W-1];
              zeros[l] = written_zero[p][k][c][n*MASK_LANES+l];
            end
            port_changed[p][k][c][n] = ((flips | zeros) != '0) && used[n*MASK_LANES/QUARTER];
          end
        end
      end
    end
  end

  // Data registers, loaded only by a step that lands
  run_flags_t [R-1:0] changed_q;
  logic       [R-1:0] read_q;

  always_ff @(posedge clk) begin
    if (land_valid) begin
      changed_q <= changed_next;
      read_q    <= read_next;
    end
  end

  for (genvar p = 0; p < R; p++) begin : g_flags
    assign flags[p].valid   = visit_q[PLAN_LAG][p];
    assign flags[p].disturb = visit_q[PLAN_LAG][p] && (read_q[p] || (changed_q[p] != '0));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam delta_t DELTA_MAX = delta_t'(2 * MAG_MAX);
  localparam delta_t DELTA_MIN = -DELTA_MAX;
  localparam post_t POST_FLOOR = post_t'(-POST_MAX - 1);

  // Enables as the requests give them in the write-back cycle, which the plan
  // must equal in every cycle
  edge_mask_t [R-1:0] own_we;
  edge_mask_t [R-1:0] request_we;

  always_comb begin
    foreach (own_we[p, k, c]) begin
      own_we[p][k][c] = req[p].valid && req[p].edges[k][c].present && !req[p].edges[k][c].pinned;
    end
  end

  group_sel_t  [R-1:0] request_sel;
  /* verilator lint_off UNUSEDSIGNAL */
  pair_order_t         request_order;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < R; p++) begin
      request_sel[p] = req[p].sel;
    end
    request_order = pair_order(request_sel, own_we);
    request_we    = request_order.port_we;
  end

  if (R == 2) begin : g_pair_request
    for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
      for (genvar c = 0; c < COLS; c++) begin : g_check_col
        a_plan_select :
        assert property (@(posedge clk) disable iff (!rst_n)
          land_valid |-> (g_pair.first_q[k][c] == {COPIES{own_we[0][k][c]}}) &&
              (g_pair.second_q[k][c] == {COPIES{request_order.second_add[k][c]}}))
        else $error("planned data selects of group %0d column %0d unlike the requests", k, c);
      end
    end
  end

  logic [     R-1:0][GROUPS-1:0][COLS-1:0] delta_bad;
  logic [     R-1:0][GROUPS-1:0][COLS-1:0] read_bad;
  logic [     R-1:0][GROUPS-1:0][COLS-1:0] read_unpinned;
  logic [     R-1:0][GROUPS-1:0][COLS-1:0] write_floor;
  logic [     R-1:0][GROUPS-1:0][COLS-1:0] landings;
  logic [     R-1:0][GROUPS-1:0][COLS-1:0] writer_found;
  logic [GROUPS-1:0]                       ports_apart;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          delta_bad[p][k][c]     = $isunknown(req[p].delta[k][c]);
          read_bad[p][k][c]      = $isunknown(wb_data[p][k][c]);
          read_unpinned[p][k][c] = 1'b0;
          write_floor[p][k][c]   = 1'b0;
          for (int n = 0; n < M; n++) begin
            if ((req[p].delta[k][c][n] > DELTA_MAX) || (req[p].delta[k][c][n] < DELTA_MIN)) begin
              delta_bad[p][k][c] = 1'b1;
            end
            if (wb_data[p][k][c][n] == POST_FLOOR) begin
              read_bad[p][k][c] = 1'b1;
            end
            // A pinned column holds +127 below Z and 0 from Z up. The first
            // quarter is below every Z, and each other quarter is all +127 or
            // all 0.
            if ((wb_data[p][k][c][n] != wb_data[p][k][c][n-n%QUARTER]) ||
                ((wb_data[p][k][c][n] != post_t'(POST_MAX)) &&
                 ((n < QUARTER) || (wb_data[p][k][c][n] != '0)))) begin
              read_unpinned[p][k][c] = 1'b1;
            end
            if (wb_wdata[p][k][c][n] == POST_FLOOR) begin
              write_floor[p][k][c] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Each write of a row block lands on exactly one port that selects its
  // bank, and each port write serves a row block that selects that bank.
  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      ports_apart[k] = 1'b1;
      for (int p = 0; p < R; p++) begin
        for (int q = p + 1; q < R; q++) begin
          if ((wb_we[p][k] != '0) && (wb_we[q][k] != '0) && (wb_sel[p][k] == wb_sel[q][k])) begin
            ports_apart[k] = 1'b0;
          end
        end
      end
    end
    for (int q = 0; q < R; q++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          landings[q][k][c]     = 1'b0;
          writer_found[q][k][c] = 1'b0;
          for (int p = 0; p < R; p++) begin
            if (wb_we[p][k][c] && (wb_sel[p][k] == req[q].sel[k])) begin
              landings[q][k][c] = landings[q][k][c] ^ 1'b1;
            end
            if (own_we[p][k][c] && (req[p].sel[k] == wb_sel[q][k])) begin
              writer_found[q][k][c] = 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar p = 0; p < R; p++) begin : g_check_port
    a_hot_select :
    assert property (@(posedge clk) disable iff (!rst_n) req[p].valid |-> (req[p].hot == group_hot(
        req[p].sel
    )))
    else $error("one-hot write-back select of processor %0d unlike the select %h", p, req[p].sel);

    for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
      for (genvar c = 0; c < COLS; c++) begin : g_check_col
        logic pinned_edge;

        assign pinned_edge = req[p].valid && req[p].edges[k][c].present &&
                             req[p].edges[k][c].pinned;

        a_no_write_absent :
        assert property (@(posedge clk) disable iff (!rst_n)
          !req[p].edges[k][c].present |-> !own_we[p][k][c])
        else $error("write on absent edge, processor %0d group %0d column %0d", p, k, c);

        a_no_write_pinned :
        assert property (@(posedge clk) disable iff (!rst_n)
          req[p].edges[k][c].pinned |-> !own_we[p][k][c])
        else $error("write on pinned edge, processor %0d group %0d column %0d", p, k, c);

        a_write_lands_once :
        assert property (@(posedge clk) disable iff (!rst_n) own_we[p][k][c] |-> landings[p][k][c])
        else $error("write of processor %0d group %0d column %0d not on exactly one port", p, k, c);

        a_port_write_owned :
        assert property (@(posedge clk) disable iff (!rst_n)
          wb_we[p][k][c] |-> writer_found[p][k][c])
        else $error("port %0d writes group %0d column %0d for no row block", p, k, c);

        a_pinned_hold :
        assert property (@(posedge clk) disable iff (!rst_n)
          pinned_edge |-> !read_unpinned[p][k][c])
        else
          $error(
              "pinned column of processor %0d group %0d column %0d is not +127 below Z and 0 above",
              p,
              k,
              c
          );

        a_delta_range :
        assert property (@(posedge clk) disable iff (!rst_n) own_we[p][k][c] |-> !delta_bad[p][k][c])
        else
          $error(
              "delta of processor %0d group %0d column %0d outside +-%0d or X", p, k, c, DELTA_MAX
          );

        a_read_range :
        assert property (@(posedge clk) disable iff (!rst_n) wb_we[p][k][c] |-> !read_bad[p][k][c])
        else $error("stored posterior of port %0d group %0d column %0d is -128 or X", p, k, c);

        a_write_range :
        assert property (@(posedge clk) disable iff (!rst_n)
          wb_we[p][k][c] |-> !write_floor[p][k][c])
        else $error("write-back of port %0d group %0d column %0d holds -128", p, k, c);
      end
    end
  end

  // Plan against the requests
  a_plan_we :
  assert property (@(posedge clk) disable iff (!rst_n) wb_we == request_we)
  else $error("planned write enables %b unlike those of the requests %b", wb_we, request_we);

  for (genvar p = 0; p < R; p++) begin : g_check_plan
    for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
      for (genvar c = 0; c < COLS; c++) begin : g_check_col
        a_plan_enable :
        assert property (@(posedge clk) disable iff (!rst_n)
          wb_enable[p][k][c] == (request_we[p][k][c] ? req[p].hot[k][c] : '0))
        else
          $error(
              "planned bank enables of port %0d group %0d column %0d unlike the request select",
              p,
              k,
              c
          );
      end
    end
  end

  for (genvar k = 0; k < GROUPS; k++) begin : g_check_bank
    a_bank_one_port :
    assert property (@(posedge clk) disable iff (!rst_n) ports_apart[k])
    else $error("two write-back ports on one bank of group %0d", k);
  end

  // Flags of each visit rebuilt from the values written and stored in the
  // write-back cycle. A column of a shared bank is found on port 0.
  logic                 written_sign_ok;
  logic                 written_zero_ok;
  logic         [R-1:0] request_valid;
  visit_flags_t [R-1:0] flags_next;
  visit_flags_t [R-1:0] flags_want;

  always_comb begin
    written_sign_ok = 1'b1;
    written_zero_ok = 1'b1;
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int n = 0; n < M; n++) begin
            post_t written;

            written = wb_wdata[p][k][c][n];
            if (wb_we[p][k][c] && (written_negative[p][k][c][n] !== written[POST_W-1])) begin
              written_sign_ok = 1'b0;
            end
            if (wb_we[p][k][c] && (written_zero[p][k][c][n] !== (written == '0))) begin
              written_zero_ok = 1'b0;
            end
          end
        end
      end
    end

    for (int p = 0; p < R; p++) begin
      logic [Z_W-1:0] size;
      logic           changed;

      size             = size_of(req[p].quarter);
      changed          = 1'b0;
      request_valid[p] = req[p].valid;
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          int port;

          port = request_we[p][k][c] ? p : 0;
          for (int n = 0; n < M; n++) begin
            post_t written;
            post_t stored;

            written = wb_wdata[port][k][c][n];
            stored  = wb_data[port][k][c][n];
            if (own_we[p][k][c] && (Z_W'(n) < size) &&
                ((written[POST_W-1] != stored[POST_W-1]) || (written == '0))) begin
              changed = 1'b1;
            end
          end
        end
      end
      flags_next[p].valid   = req[p].valid;
      flags_next[p].disturb = req[p].valid && (req[p].read_unsat || changed);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_want <= '0;
    end else begin
      flags_want <= flags_next;
    end
  end

  a_written_sign :
  assert property (@(posedge clk) disable iff (!rst_n) written_sign_ok)
  else $error("written sign unlike bit 7 of the saturated write");

  a_written_zero :
  assert property (@(posedge clk) disable iff (!rst_n) written_zero_ok)
  else $error("zero test of a written lane unlike the saturated write");

  for (genvar p = 0; p < R; p++) begin : g_check_flags
    a_flags :
    assert property (@(posedge clk) disable iff (!rst_n) flags[p] == flags_want[p])
    else
      $error(
          "flags of processor %0d are %b, the written and stored values give %b",
          p,
          flags[p],
          flags_want[p]
      );
  end

  a_land_valid :
  assert property (@(posedge clk) disable iff (!rst_n) visit_q[PLAN_LAG-1] == request_valid)
  else
    $error(
        "landing visit valids %b unlike the request valids %b", visit_q[PLAN_LAG-1], request_valid
    );

  // A shared bank holds one position, so both row blocks are of its frame
  if (R == 2) begin : g_pair_frame
    a_pair_quarter :
    assert property (@(posedge clk) disable iff (!rst_n)
      (request_order.second_add != '0) |-> (req[0].quarter == req[1].quarter))
    else
      $error(
          "row blocks of a shared bank with Z quarters %0d and %0d", req[0].quarter, req[1].quarter
      );
  end

  // Plan and flag registers hold through a clock without a step in their
  // stage. The store enables are zero there instead.
  a_plan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(issue_step) |-> $stable(plan_q[0]))
  else $error("first plan register changed without a step");

  for (genvar d = 1; d < PLAN_LAG - 1; d++) begin : g_plan_quiet
    a_plan_line_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        step_valid[d-1]
    ) |-> $stable(
        plan_q[d]
    ))
    else $error("plan register %0d changed without a step", d);
  end

  a_enable_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      plan_valid
  ) |-> (enable_q == '0) && (we_q == '0))
  else $error("store enables set without a step");

  a_flag_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      land_valid
  ) |-> $stable(
      changed_q
  ) && $stable(
      read_q
  ))
  else $error("visit flag registers changed without a step");

  if (R == 2) begin : g_pair_quiet
    a_select_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        plan_valid
    ) |-> $stable(
        g_pair.first_q
    ) && $stable(
        g_pair.second_q
    ))
    else $error("pair data selects changed without a step");

    a_first_line_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        issue_step
    ) |-> $stable(
        g_pair.first_line[0]
    ) && $stable(
        g_pair.second_line[0]
    ))
    else $error("first pair select register changed without a step");

    for (genvar d = 1; d < PLAN_LAG - 1; d++) begin : g_line_quiet
      a_line_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          step_valid[d-1]
      ) |-> $stable(
          g_pair.first_line[d]
      ) && $stable(
          g_pair.second_line[d]
      ))
      else $error("pair select register %0d changed without a step", d);
    end
  end
`endif

endmodule
