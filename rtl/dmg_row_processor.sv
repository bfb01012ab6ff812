// =============================================================================
// dmg_row_processor.sv : pipelined row update of one row block
// =============================================================================

module dmg_row_processor
  import dmg_pkg::*;
#(
    parameter type issue_t     = dmg_pkg::issue_t,
    parameter type msg_row_t   = dmg_pkg::msg_row_t,
    parameter type msg_write_t = dmg_pkg::msg_write_t,
    parameter type wb_req_t    = dmg_pkg::wb_req_t
) (
    input logic clk,
    input logic rst_n,

    // Issue and its store reads
    input issue_t                                 issue,
    input post_t    [GROUPS-1:0][COLS-1:0][M-1:0] issue_post,
    input msg_row_t                               issue_state,

    // Results
    output wb_req_t    wb_req,
    output msg_write_t msg_write
);

  // Issue to result registers, the write-back adds the last cycle of D
  localparam int unsigned LATENCY = 4;

  // The first flag, the present flags, the inverse shift amounts and sizes
  // and the write-back select steer every lane, so each run of lanes reads
  // its own register copy.
  typedef delta_t [M-1:0] delta_lanes_t;
  typedef qsn_amount_t [GROUPS-1:0][COLS-1:0][COPIES-1:0] inverse_amount_t;
  typedef logic [COPIES-1:0][EDGES-1:0] present_copies_t;
  typedef logic [MASK_RUNS-1:0][EDGES-1:0] live_copies_t;

  function automatic logic [EDGES-1:0] present_edges(input issue_edges_t edges);
    logic [EDGES-1:0] present;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        present[COLS*k+c] = edges[k][c].present;
      end
    end
    return present;
  endfunction

  // Present edges of each mask run, none in a run at or above Z
  function automatic live_copies_t live_edges(input issue_edges_t edges, input quarter_t quarter);
    live_copies_t                live;
    logic         [QUARTERS-1:0] used;

    used = quarter_mask(quarter);
    for (int n = 0; n < MASK_RUNS; n++) begin
      live[n] = present_edges(edges) & {EDGES{used[n*MASK_LANES/QUARTER]}};
    end
    return live;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic load_valid;
  logic sort_valid;
  logic update_valid;
  logic result_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid   <= 1'b0;
      sort_valid   <= 1'b0;
      update_valid <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      load_valid   <= issue.valid;
      sort_valid   <= load_valid;
      update_valid <= sort_valid;
      result_valid <= update_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Forward shift
  // ---------------------------------------------------------------------------
  // The rotation runs in the issue cycle behind the store read, from amounts
  // that the code table registers, and leaves the load step the subtraction
  // and the clip.
  post_t [GROUPS-1:0][COLS-1:0][M-1:0] issue_lambda;

  for (genvar k = 0; k < GROUPS; k++) begin : g_forward_group
    for (genvar c = 0; c < COLS; c++) begin : g_forward_col
      dmg_qsn_network #(
          .LANES (M),
          .LANE_W(POST_W),
          .COPIES(1)
      ) u_forward (
          .up      (issue.forward[k][c].up),
          .down    (issue.forward[k][c].down),
          .split   (issue.forward[k][c].split),
          .data_in (issue_post[k][c]),
          .data_out(issue_lambda[k][c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Data registers in this module carry no reset, every one of them is
  // qualified by the valid bit of its stage. load_post holds the posteriors
  // already in check-lane order.
  logic         [ENTRY_W-1:0]                  load_entry;
  quarter_t                                    load_quarter;
  group_sel_t                                  load_sel;
  issue_edges_t                                load_edges;
  post_t        [ GROUPS-1:0][COLS-1:0][M-1:0] load_post;
  msg_row_t                                    load_state;

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      load_entry   <= issue.entry;
      load_quarter <= issue.quarter;
      load_sel     <= issue.sel;
      load_edges   <= issue.edges;
      load_post    <= issue_lambda;
      load_state   <= issue_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue pipeline
  // ---------------------------------------------------------------------------
  logic         [ENTRY_W-1:0] sort_entry;
  quarter_t                   sort_quarter;
  group_sel_t                 sort_sel;
  issue_edges_t               sort_edges;
  logic         [ENTRY_W-1:0] update_entry;
  group_sel_t                 update_sel;
  issue_edges_t               update_edges;

  always_ff @(posedge clk) begin
    if (load_valid) begin
      sort_entry   <= load_entry;
      sort_quarter <= load_quarter;
      sort_sel     <= load_sel;
      sort_edges   <= load_edges;
    end
    if (sort_valid) begin
      update_entry <= sort_entry;
      update_sel   <= sort_sel;
      update_edges <= sort_edges;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane copies
  // ---------------------------------------------------------------------------
  // The inverse amounts, Z - s among them, are worked out a step ahead so
  // that the update step starts its shift networks from flops.
  inverse_amount_t sort_amount;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        sort_amount[k][c] = {COPIES{qsn_amount(sort_edges[k][c].shift, sort_quarter, 1'b1)}};
      end
    end
  end

  // Synthesis would join the equal copies, keep holds them apart
  (* keep *)
  logic            [COPIES-1:0] load_first;
  (* keep *)
  live_copies_t                 load_live;
  (* keep *)
  present_copies_t              sort_present;
  (* keep *)
  inverse_amount_t              update_amount;
  (* keep *)
  live_copies_t                 update_present;
  quarter_t                     update_quarter;

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      load_first <= {COPIES{issue.first}};
      load_live  <= live_edges(issue.edges, issue.quarter);
    end
    if (load_valid) begin
      sort_present <= {COPIES{present_edges(load_edges)}};
    end
    if (sort_valid) begin
      update_amount  <= sort_amount;
      update_quarter <= sort_quarter;
      update_present <= live_edges(sort_edges, sort_quarter);
    end
  end

  // ---------------------------------------------------------------------------
  // Check units
  // ---------------------------------------------------------------------------
  delta_lanes_t [EDGES-1:0] check_delta;
  msg_row_t                 check_state;
  logic         [    M-1:0] lane_unsat;

  for (genvar r = 0; r < M; r++) begin : g_check
    post_t  [EDGES-1:0] lane_lambda;
    delta_t [EDGES-1:0] lane_delta;

    for (genvar e = 0; e < EDGES; e++) begin : g_edge
      assign lane_lambda[e]    = load_post[e/COLS][e%COLS][r];
      assign check_delta[e][r] = lane_delta[e];
    end

    dmg_check_unit u_check (
        .clk           (clk),
        .rst_n         (rst_n),
        .load_enable   (load_valid),
        .first         (load_first[r/COPY_LANES]),
        .state         (load_state[r]),
        .lambda        (lane_lambda),
        .load_present  (load_live[r/MASK_LANES]),
        .read_unsat    (lane_unsat[r]),
        .sort_enable   (sort_valid),
        .sort_present  (sort_present[r/COPY_LANES]),
        .update_present(update_present[r/MASK_LANES]),
        .delta         (lane_delta),
        .state_new     (check_state[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Read flag
  // ---------------------------------------------------------------------------
  // The lane flags are joined by mask run in the load step and to one bit in
  // the sort step. Both steps are short beside the subtraction and the sort.
  logic [MASK_RUNS-1:0] load_unsat;
  logic [MASK_RUNS-1:0] sort_unsat;
  logic                 update_read_unsat;

  always_comb begin
    for (int n = 0; n < MASK_RUNS; n++) begin
      load_unsat[n] = lane_unsat[n*MASK_LANES+:MASK_LANES] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      sort_unsat <= load_unsat;
    end
    if (sort_valid) begin
      update_read_unsat <= sort_unsat != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse shift
  // ---------------------------------------------------------------------------
  // Output lanes at and above Z carry whatever the lower network holds. The
  // store takes them, and nothing reads those lanes of a position.
  delta_row_t update_delta;

  for (genvar k = 0; k < GROUPS; k++) begin : g_inverse_group
    for (genvar c = 0; c < COLS; c++) begin : g_inverse_col
      shift_t [COPIES-1:0]          up;
      shift_t [COPIES-1:0]          down;
      logic   [COPIES-1:0][Z_W-1:0] split;

      for (genvar n = 0; n < COPIES; n++) begin : g_copy
        assign up[n]    = update_amount[k][c][n].up;
        assign down[n]  = update_amount[k][c][n].down;
        assign split[n] = update_amount[k][c][n].split;
      end

      dmg_qsn_network #(
          .LANES (M),
          .LANE_W(DELTA_W),
          .COPIES(COPIES)
      ) u_inverse (
          .up      (up),
          .down    (down),
          .split   (split),
          .data_in (check_delta[COLS*k+c]),
          .data_out(update_delta[k][c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  logic         [ENTRY_W-1:0] result_entry;
  quarter_t                   result_quarter;
  logic                       result_read_unsat;
  group_sel_t                 result_sel;
  issue_edges_t               result_edges;
  delta_row_t                 result_delta;
  msg_row_t                   result_state;

  // The write-back select leaves decoded, one copy per column and lane run
  (* keep *)
  group_hot_t                 result_hot;

  always_ff @(posedge clk) begin
    if (update_valid) begin
      result_entry      <= update_entry;
      result_quarter    <= update_quarter;
      result_read_unsat <= update_read_unsat;
      result_sel        <= update_sel;
      result_hot        <= group_hot(update_sel);
      result_edges      <= update_edges;
      result_delta      <= update_delta;
      result_state      <= check_state;
    end
  end

  always_comb begin
    wb_req.valid      = result_valid;
    wb_req.quarter    = result_quarter;
    wb_req.read_unsat = result_read_unsat;
    wb_req.sel        = result_sel;
    wb_req.hot        = result_hot;
    wb_req.edges      = result_edges;
    wb_req.delta      = result_delta;
  end

  // Message write leaves with the write-back
  always_comb begin
    msg_write.valid = result_valid;
    msg_write.entry = result_entry;
    msg_write.state = result_state;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (LATENCY != D - 1) begin : g_latency_check
    $error("dmg_row_processor: %0d result registers do not match D = %0d", LATENCY, D);
  end

`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  localparam int DELTA_LIMIT = 2 * MAG_MAX;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    group_sel_t         sel;
    issue_edges_t       edges;
  } trace_t;

  int unsigned issue_degree;
  trace_t      issue_history    [LATENCY];
  logic        result_match;
  logic        delta_ok;
  logic        state_ok;
  logic        load_copies_ok;
  logic        sort_copies_ok;
  logic        update_copies_ok;
  logic        shift_ok;
  logic        masked_quiet;

  assign issue_degree = $countones(present_edges(issue.edges));

  // Issue delay line, compared with the result that leaves
  always_ff @(posedge clk) begin
    issue_history[0].valid <= issue.valid;
    issue_history[0].entry <= issue.entry;
    issue_history[0].sel   <= issue.sel;
    issue_history[0].edges <= issue.edges;
    for (int n = 1; n < LATENCY; n++) begin
      issue_history[n] <= issue_history[n-1];
    end
  end

  always_comb begin
    trace_t past;

    past         = issue_history[LATENCY-1];
    result_match = past.valid && (wb_req.sel == past.sel) && (wb_req.edges == past.edges);
    if (msg_write.entry != past.entry) begin
      result_match = 1'b0;
    end
  end

  always_comb begin
    delta_ok = 1'b1;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          int   value;
          logic absent;

          value  = int'(result_delta[k][c][n]);
          absent = !result_edges[k][c].present;
          if ($isunknown(result_delta[k][c][n])) begin
            delta_ok = 1'b0;
          end
          if ((value > DELTA_LIMIT) || (value < -DELTA_LIMIT)) begin
            delta_ok = 1'b0;
          end
          if (absent && (value != 0)) begin
            delta_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    logic [EDGES-1:0] present;

    present  = present_edges(result_edges);
    state_ok = 1'b1;
    for (int n = 0; n < M; n++) begin
      msg_state_t value;

      value = result_state[n];
      if ($isunknown(value) || (value.min1 > value.min2) || !present[value.idx]) begin
        state_ok = 1'b0;
      end
      if ((value.sign & ~present) != '0) begin
        state_ok = 1'b0;
      end
    end
  end

  always_comb begin
    load_copies_ok   = load_first == {COPIES{load_first[0]}};
    sort_copies_ok   = 1'b1;
    update_copies_ok = 1'b1;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        qsn_amount_t inverse;
        inverse = qsn_amount(update_edges[k][c].shift, update_quarter, 1'b1);
        for (int n = 0; n < COPIES; n++) begin
          if (update_amount[k][c][n] !== inverse) begin
            update_copies_ok = 1'b0;
          end
        end
      end
    end
    for (int n = 0; n < COPIES; n++) begin
      if (sort_present[n] !== present_edges(sort_edges)) begin
        sort_copies_ok = 1'b0;
      end
    end
    if (update_present !== live_edges(update_edges, update_quarter)) begin
      update_copies_ok = 1'b0;
    end
  end

  // A present edge shifts by less than Z, with the forward amounts of its shift
  always_comb begin
    shift_ok = !$isunknown(issue.quarter);
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        logic [Z_W-1:0] size;
        qsn_amount_t    forward;
        size    = size_of(issue.quarter);
        forward = qsn_amount(issue.edges[k][c].shift, issue.quarter, 1'b0);
        if (issue.edges[k][c].present && (Z_W'(issue.edges[k][c].shift) >= size)) begin
          shift_ok = 1'b0;
        end
        if (issue.edges[k][c].present && (issue.forward[k][c] !== forward)) begin
          shift_ok = 1'b0;
        end
      end
    end
  end

  // Check lanes at and above Z hand the inverse shift no delta
  always_comb begin
    logic [Z_W-1:0] size;

    size         = size_of(update_quarter);
    masked_quiet = 1'b1;
    for (int e = 0; e < EDGES; e++) begin
      for (int r = 0; r < M; r++) begin
        if ((Z_W'(r) >= size) && (check_delta[e][r] !== '0)) begin
          masked_quiet = 1'b0;
        end
      end
    end
  end

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(issue.valid))
  else $error("issue valid unknown");

  a_issue_shift :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> shift_ok)
  else $error("issue shift at or above Z = %0d", size_of(issue.quarter));

  a_issue_degree :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> issue_degree >= 2)
  else $error("issue with %0d present edges", issue_degree);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> ##LATENCY wb_req.valid)
  else $error("row processor result missing %0d cycles after its issue", LATENCY);

  a_result_match :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req.valid |-> result_match)
  else $error("row processor result does not match its issue %0d cycles earlier", LATENCY);

  a_result_pair :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req.valid == msg_write.valid)
  else $error("write-back and message write out of step");

  a_delta_range :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req.valid |-> delta_ok)
  else $error("delta out of range or on an absent edge");

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_valid |-> load_copies_ok) and (sort_valid |-> sort_copies_ok) and
    (update_valid |-> update_copies_ok) and (result_valid |-> (result_hot == group_hot(
      result_sel
  ))))
  else $error("lane copies of a control field differ in a valid stage");

  a_masked_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> masked_quiet)
  else $error("check lane at or above Z = %0d wrote a delta", size_of(update_quarter));

  a_state_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) msg_write.valid |-> state_ok)
  else $error("message state inconsistent");

  // A pinned column reads +127 in every check lane below Z, so its sign is 0
  // and it is never a zero posterior.
  logic pinned_ok;

  always_comb begin
    logic [Z_W-1:0] size;

    size      = size_of(load_quarter);
    pinned_ok = 1'b1;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int r = 0; r < M; r++) begin
          if (load_edges[k][c].present && load_edges[k][c].pinned && (Z_W'(r) < size) &&
              (load_post[k][c][r] !== post_t'(POST_MAX))) begin
            pinned_ok = 1'b0;
          end
        end
      end
    end
  end

  a_pinned_read :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> pinned_ok)
  else $error("pinned column does not read +127 below Z = %0d", size_of(load_quarter));

  // Registers of each step, which hold through a clock without an issue
  localparam int unsigned LOAD_W = $bits({load_entry, load_quarter, load_sel, load_edges});
  localparam int unsigned LOAD_LANES_W = $bits({load_first, load_live, load_post, load_state});
  localparam int unsigned SORT_W = $bits({sort_entry, sort_quarter, sort_sel, sort_edges});
  localparam int unsigned SORT_LANES_W = $bits({sort_present, sort_unsat});
  localparam int unsigned UPDATE_W = $bits(
      {update_entry, update_sel, update_edges, update_read_unsat}
  );
  localparam int unsigned UPDATE_LANES_W = $bits({update_quarter, update_amount, update_present});
  localparam int unsigned RESULT_W = $bits({result_entry, result_quarter, result_read_unsat});
  localparam int unsigned RESULT_LANES_W = $bits({result_sel, result_hot, result_edges});

  logic [LOAD_W+LOAD_LANES_W-1:0] load_regs;
  logic [SORT_W+SORT_LANES_W-1:0] sort_regs;
  logic [UPDATE_W+UPDATE_LANES_W-1:0] update_regs;
  logic [RESULT_W+RESULT_LANES_W-1:0] result_regs;

  assign load_regs = {
    load_entry, load_quarter, load_sel, load_edges, load_first, load_live, load_post, load_state
  };
  assign sort_regs = {sort_entry, sort_quarter, sort_sel, sort_edges, sort_present, sort_unsat};
  assign update_regs = {
    update_entry,
    update_sel,
    update_edges,
    update_quarter,
    update_amount,
    update_present,
    update_read_unsat
  };
  assign result_regs = {
    result_entry, result_quarter, result_read_unsat, result_sel, result_hot, result_edges
  };

  a_load_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(issue.valid) |-> $stable(load_regs))
  else $error("load registers changed without an issue");

  a_sort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(load_valid) |-> $stable(sort_regs))
  else $error("sort registers changed without an issue");

  a_update_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(sort_valid) |-> $stable(update_regs))
  else $error("update registers changed without an issue");

  // Deltas and message state apart, being the widest
  a_result_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(update_valid) || $stable(result_regs))
  else $error("result registers changed without an issue");

  a_result_data_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(update_valid) || $stable(result_delta))
  else $error("result deltas changed without an issue");

  a_result_state_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(update_valid) || $stable(result_state))
  else $error("result message state changed without an issue");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
