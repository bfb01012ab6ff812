// =============================================================================
// dmg_writeback_props.sv : exactly-once delta write-back and bank use
// =============================================================================

module dmg_writeback_props
  import dmg_pkg::*;
#(
    parameter type issue_req_t = dmg_pkg::issue_req_t,
    parameter type issue_t     = dmg_pkg::issue_t,
    parameter type wb_req_t    = dmg_pkg::wb_req_t,
    parameter type msg_write_t = dmg_pkg::msg_write_t,
    parameter type commit_t    = dmg_pkg::commit_t
) (
    input logic clk,
    input logic rst_n,

    // Shared structs carry fields that these checks do not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Sequencer request, one clock ahead of its issue
    input issue_req_t issue_req,

    // Issue of the code table
    input issue_t issue,

    // Row processor results
    input wb_req_t    wb_req,
    input msg_write_t msg_write,

    // Writes into the window LLR store
    input commit_t commit,

    /* verilator lint_on UNUSEDSIGNAL */
    input group_sel_t                        wb_sel,
    input logic       [GROUPS-1:0][COLS-1:0] wb_we
);

  localparam int unsigned LAG = D - 1;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned SINCE_W = $clog2(D + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(D);

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic [BANK_W-1:0]  newest;
    group_sel_t         sel;
    issue_edges_t       edges;
  } trace_t;

  // Bank of the position with offset j from a newest bank
  function automatic logic [BANK_W-1:0] bank_back(input logic [BANK_W-1:0] newest,
                                                  input logic [GROUP_W-1:0] offset);
    return (newest >= BANK_W'(offset)) ? newest - BANK_W'(offset) :
        newest + BANK_W'(NB) - BANK_W'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue trail
  // ---------------------------------------------------------------------------
  logic   [BANK_W-1:0] newest_q;
  trace_t              trail_q  [LAG];
  trace_t              due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
      for (int d = 0; d < LAG; d++) begin
        trail_q[d] <= '0;
      end
    end else begin
      newest_q          <= issue_req.bank;
      trail_q[0].valid  <= issue.valid;
      trail_q[0].entry  <= issue.entry;
      trail_q[0].newest <= newest_q;
      trail_q[0].sel    <= issue.sel;
      trail_q[0].edges  <= issue.edges;
      for (int d = 1; d < LAG; d++) begin
        trail_q[d] <= trail_q[d-1];
      end
    end
  end

  assign due = trail_q[LAG-1];

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  logic [    NB-1:0] commit_hit;
  logic [    NB-1:0] writeback_hit;
  logic [GROUPS-1:0] group_ok;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      commit_hit[b]    = commit.valid && (commit.bank == BANK_W'(b));
      writeback_hit[b] = (wb_we[b%GROUPS] != '0) && (wb_sel[b%GROUPS] == GSEL_W'(b / GROUPS));
    end

    // Group k holds the position with offset (newest - k) mod 4
    for (int k = 0; k < GROUPS; k++) begin
      logic [GROUP_W-1:0] offset;
      logic [ BANK_W-1:0] bank;

      offset = due.newest[GROUP_W-1:0] - GROUP_W'(k);
      bank = bank_back(due.newest, offset);
      group_ok[k] = (wb_we[k] == '0) ||
          (due.valid && ((int'(wb_sel[k]) * GROUPS + k) == int'(bank)));
    end
  end

  // ---------------------------------------------------------------------------
  // Issue spacing per message entry
  // ---------------------------------------------------------------------------
  logic [  W_MAX-1:0][SINCE_W-1:0] since_q;
  logic [SINCE_W-1:0]              since;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= {W_MAX{SINCE_MAX}};
    end else begin
      for (int e = 0; e < W_MAX; e++) begin
        if (issue.valid && (issue.entry == ENTRY_W'(e))) begin
          since_q[e] <= SINCE_W'(1);
        end else if (since_q[e] != SINCE_MAX) begin
          since_q[e] <= since_q[e] + SINCE_W'(1);
        end
      end
    end
  end

  assign since = since_q[issue.entry];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic result_ok;
  logic route_ok;
  logic entry_ok;
  logic banks_ok;
  logic apart_ok;

  always_comb begin
    result_ok = (wb_req.valid == due.valid) && (msg_write.valid == due.valid);
    route_ok  = (wb_req.sel == due.sel) && (wb_req.edges == due.edges);
    entry_ok  = msg_write.entry == due.entry;
    banks_ok  = &group_ok;
    apart_ok  = (commit_hit & writeback_hit) == '0;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_writeback_per_issue : assert (result_ok);
      if (wb_req.valid) begin
        a_writeback_route : assert (route_ok);
      end
      a_writeback_banks : assert (banks_ok);
      if (msg_write.valid) begin
        a_message_entry : assert (entry_ok);
      end
      a_commit_apart : assert (apart_ok);
      if (issue.valid) begin
        a_entry_spacing : assert (since >= SINCE_W'(D));
      end
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_writeback_per_issue :
  assert property (@(posedge clk) disable iff (!rst_n) result_ok)
  else
    $error(
        "write-back %0b and message write %0b, issue %0d cycles before %0b",
        wb_req.valid,
        msg_write.valid,
        LAG,
        due.valid
    );

  a_writeback_route :
  assert property (@(posedge clk) disable iff (!rst_n) wb_req.valid |-> route_ok)
  else $error("write-back selects or edges unlike its issue");

  a_writeback_banks :
  assert property (@(posedge clk) disable iff (!rst_n) banks_ok)
  else $error("write-back outside the banks of its row block, groups %b", group_ok);

  a_message_entry :
  assert property (@(posedge clk) disable iff (!rst_n) msg_write.valid |-> entry_ok)
  else $error("message write to entry %0d, issue read entry %0d", msg_write.entry, due.entry);

  a_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) apart_ok)
  else $error("commit and write-back on one bank, mask %b", commit_hit & writeback_hit);

  a_entry_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> since >= SINCE_W'(D))
  else $error("entry %0d issued %0d cycles after its previous issue", issue.entry, since);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
