// =============================================================================
// dmg_skip_props.sv : early-stopping skips and their quiet stores
// =============================================================================

module dmg_skip_props
  import dmg_pkg::*;
#(
    parameter type issue_req_t = dmg_pkg::issue_req_t,
    parameter type issue_t     = dmg_pkg::issue_t,
    parameter type wb_req_t    = dmg_pkg::wb_req_t,
    parameter type msg_write_t = dmg_pkg::msg_write_t
) (
    input logic clk,
    input logic rst_n,

    // Shared structs carry fields that these checks do not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Requests of the sequencer, the skip of the settle unit for the issue
    // loaded in this clock and the ES of the frame context of each request
    input issue_req_t [R-1:0] issue_req,
    input logic       [R-1:0] skip,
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

  // ---------------------------------------------------------------------------
  // Requests and their outcome
  // ---------------------------------------------------------------------------
  // A request of clock n is issued or skipped in clock n + 1.
  logic [R-1:0] request_valid_q;
  logic [R-1:0] request_first_q;
  logic [R-1:0] request_es_q;
  logic [R-1:0] request_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= '0;
      request_first_q <= '0;
      request_es_q    <= '0;
      request_stop_q  <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        request_valid_q[p] <= issue_req[p].valid;
        request_first_q[p] <= issue_req[p].first;
        request_es_q[p]    <= es[p];
        request_stop_q[p]  <= issue_req[p].valid && skip[p] && es[p];
      end
    end
  end

  logic [R-1:0] skipped_now;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      skipped_now[p] = request_valid_q[p] && !issue[p].valid;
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
  logic [R-1:0] first_ok;
  logic [R-1:0] es_ok;
  logic [R-1:0] hold_ok;
  logic [R-1:0] quiet_ok;
  logic         count_ok;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      rule_ok[p]  = skipped_now[p] == request_stop_q[p];
      first_ok[p] = !skipped_now[p] || !request_first_q[p];
      es_ok[p]    = !skipped_now[p] || request_es_q[p];
      hold_ok[p]  = issue[p].valid || !held_known_q ||
          ((issue[p].sel == held_q[p].sel) && (issue_hot[p] == held_hot_q[p]) &&
           (issue[p].entry == held_q[p].entry) && (issue[p].first == held_q[p].first));
      quiet_ok[p] = !due[p] ||
          (!wb_req[p].valid && !msg_write[p].valid && (wb_we[p] == '0) && (wb_enable[p] == '0));
    end
    count_ok = int'(skipped) == $countones(skipped_now);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_skip_rule : assert (&rule_ok);
      a_skip_not_first : assert (&first_ok);
      a_skip_es : assert (&es_ok);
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
  else $error("issue skipped unlike its skip and ES, %b", rule_ok);

  a_skip_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) &first_ok)
  else $error("first visit skipped, %b", first_ok);

  a_skip_es :
  assert property (@(posedge clk) disable iff (!rst_n) &es_ok)
  else $error("issue of a frame with ES = 0 skipped, %b", es_ok);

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
