// =============================================================================
// dmg_skip_props.sv : early-stopping skips and their quiet stores
// =============================================================================

module dmg_skip_props
  import dmg_pkg::*;
#(
    parameter type grid_t      = dmg_pkg::grid_t,
    parameter type cfg_t       = dmg_pkg::cfg_t,
    parameter type issue_req_t = dmg_pkg::issue_req_t,
    parameter type issue_t     = dmg_pkg::issue_t,
    parameter type wb_req_t    = dmg_pkg::wb_req_t,
    parameter type msg_write_t = dmg_pkg::msg_write_t,

    // W of every frame
    parameter int unsigned SET_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Shared structs carry fields that these checks do not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Slot grid and applied set of the sequencer
    input grid_t grid,
    input cfg_t  applied,

    // Requests of the sequencer, its skip for the issue loaded in this clock
    // and the ES of the frame context that each request names
    input issue_req_t [R-1:0] issue_req,
    input logic               skip,
    input logic       [R-1:0] es,

    // Issues of the code table and the store read selects
    input issue_t     [R-1:0] issue,
    input group_hot_t [R-1:0] issue_hot,

    // Row processor results and the write-back port enables
    input wb_req_t    [R-1:0]                        wb_req,
    input msg_write_t [R-1:0]                        msg_write,
    input logic       [R-1:0][GROUPS-1:0][COLS-1:0] wb_we,
    input group_hot_t [R-1:0]                        wb_enable,

    /* verilator lint_on UNUSEDSIGNAL */

    // Skip count of the status
    input logic [SKIP_W-1:0] skipped
);

  localparam int unsigned LAG = D - 1;
  localparam int unsigned SET_STEPS = (SET_W + R - 1) / R;
  localparam int unsigned SET_SPACING = (SET_STEPS > D) ? SET_STEPS : D;

  // Cycle c_0 + 1 of the issue as the slot cycle of its request, two clocks
  // before the issue
  localparam int unsigned FIRST_SKIP = SET_STEPS + ES_F;

  // ---------------------------------------------------------------------------
  // Requests and their outcome
  // ---------------------------------------------------------------------------
  // The request of clock n was formed at slot cycle grid.cycle of clock
  // n - 1 and its issue, or its skip, shows in clock n + 1.
  logic   [      R-1:0] request_valid_q;
  logic   [      R-1:0] request_stop_q;
  logic   [CYCLE_W-1:0] step_cycle_q;
  logic   [CYCLE_W-1:0] request_cycle_q;
  logic                 first_q;
  logic                 skip_q;
  logic   [    W_W-1:0] applied_w_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= '0;
      request_stop_q  <= '0;
      step_cycle_q    <= '0;
      request_cycle_q <= '0;
      first_q         <= 1'b0;
      skip_q          <= 1'b0;
      applied_w_q     <= CFG_RESET.w;
    end else begin
      for (int p = 0; p < R; p++) begin
        request_valid_q[p] <= issue_req[p].valid;
        request_stop_q[p]  <= issue_req[p].valid && skip && es[p];
      end
      step_cycle_q    <= grid.cycle;
      request_cycle_q <= step_cycle_q;
      first_q         <= grid.first;
      skip_q          <= skip;
      applied_w_q     <= applied.w;
    end
  end

  logic [R-1:0] skipped_now;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      skipped_now[p] = request_valid_q[p] && !issue[p].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Skip rise
  // ---------------------------------------------------------------------------
  // A clean pass i of the slot is known at c_i, and the skip state rises at
  // the end of that clock, with the request of slot cycle i S + N + F.
  logic rise_ok;

  always_comb begin
    logic [CYCLE_W:0] known;

    known   = (CYCLE_W + 1)'(steps(applied_w_q)) + (CYCLE_W + 1)'(ES_F);
    rise_ok = 1'b0;
    for (int i = 0; i < I_MAX; i++) begin
      rise_ok = rise_ok || ({1'b0, step_cycle_q} == known);
      known   = known + (CYCLE_W + 1)'(spacing(applied_w_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Store reads through a bubble
  // ---------------------------------------------------------------------------
  issue_t     [R-1:0] held_q;
  group_hot_t [R-1:0] held_hot_q;
  logic               held_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      held_hot_q   <= '0;
      held_known_q <= 1'b0;
    end else begin
      held_q       <= issue;
      held_hot_q   <= issue_hot;
      held_known_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Skip trail to the write-back
  // ---------------------------------------------------------------------------
  logic [R-1:0] trail_q[LAG];
  logic [R-1:0] due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < LAG; d++) begin
        trail_q[d] <= '0;
      end
    end else begin
      trail_q[0] <= skipped_now;
      for (int d = 1; d < LAG; d++) begin
        trail_q[d] <= trail_q[d-1];
      end
    end
  end

  assign due = trail_q[LAG-1];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [R-1:0] rule_ok;
  logic [R-1:0] hold_ok;
  logic [R-1:0] quiet_ok;
  logic         held_ok;
  logic         start_ok;
  logic         count_ok;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      rule_ok[p] = (skipped_now[p] == request_stop_q[p]) &&
          (!skipped_now[p] || ((request_cycle_q >= CYCLE_W'(SET_SPACING)) &&
                               (request_cycle_q >= CYCLE_W'(FIRST_SKIP))));
      hold_ok[p] = issue[p].valid || !held_known_q ||
          ((issue[p].sel == held_q[p].sel) && (issue_hot[p] == held_hot_q[p]) &&
           (issue[p].entry == held_q[p].entry) && (issue[p].first == held_q[p].first));
      quiet_ok[p] = !due[p] ||
          (!wb_req[p].valid && !msg_write[p].valid && (wb_we[p] == '0) && (wb_enable[p] == '0));
    end
    held_ok  = !skip_q || first_q || skip;
    start_ok = !skip || skip_q || rise_ok;
    count_ok = int'(skipped) == $countones(skipped_now);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_skip_rule : assert (&rule_ok);
      a_skip_rise : assert (start_ok);
      a_skip_held : assert (held_ok);
      a_skip_reads_hold : assert (&hold_ok);
      a_skip_no_write : assert (&quiet_ok);
      a_skip_count : assert (count_ok);
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_skip_rule :
  assert property (@(posedge clk) disable iff (!rst_n) &rule_ok)
  else $error("skip outside early stopping or before cycle c_0 + 1, %b", rule_ok);

  a_skip_rise :
  assert property (@(posedge clk) disable iff (!rst_n) start_ok)
  else $error("skipping started at slot cycle %0d, not after a pass end", step_cycle_q);

  a_skip_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok)
  else $error("skipping stopped before the end of its slot");

  a_skip_reads_hold :
  assert property (@(posedge clk) disable iff (!rst_n) &hold_ok)
  else $error("store read selects changed without a valid issue, %b", hold_ok);

  a_skip_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) &quiet_ok)
  else $error("store write %0d cycles after a skipped issue, %b", LAG, quiet_ok);

  a_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("skip count %0d unlike the skipped requests %b", skipped, skipped_now);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
