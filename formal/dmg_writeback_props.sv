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
    parameter type commit_t    = dmg_pkg::commit_t,

    // W of every frame
    parameter int unsigned SET_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Shared structs carry fields that these checks do not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Sequencer requests, one clock ahead of their issues, one per row
    // processor (p = 0 holds the older row block of a pair)
    input issue_req_t [R-1:0] issue_req,

    // Issues of the code table
    input issue_t [R-1:0] issue,

    // Row processor results
    input wb_req_t    [R-1:0] wb_req,
    input msg_write_t [R-1:0] msg_write,

    // Writes into the window LLR store
    input commit_t commit,

    /* verilator lint_on UNUSEDSIGNAL */
    input group_sel_t [R-1:0]                        wb_sel,
    input logic       [R-1:0][GROUPS-1:0][COLS-1:0] wb_we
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
  logic   [R-1:0][BANK_W-1:0] newest_q;
  trace_t [R-1:0]             trail_q  [LAG];
  trace_t [R-1:0]             due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
      for (int d = 0; d < LAG; d++) begin
        trail_q[d] <= '0;
      end
    end else begin
      for (int p = 0; p < R; p++) begin
        newest_q[p]          <= issue_req[p].bank;
        trail_q[0][p].valid  <= issue[p].valid;
        trail_q[0][p].entry  <= issue[p].entry;
        trail_q[0][p].newest <= newest_q[p];
        trail_q[0][p].sel    <= issue[p].sel;
        trail_q[0][p].edges  <= issue[p].edges;
      end
      for (int d = 1; d < LAG; d++) begin
        trail_q[d] <= trail_q[d-1];
      end
    end
  end

  assign due = trail_q[LAG-1];

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------
  // The banks of a row block are its four positions, newest back to newest -
  // 3, one in each group. The row blocks of a pair share three of them, and
  // a shared bank takes one write of the pair, so a port may write any bank
  // of the pair due, never one outside it, and no two ports write one bank.
  logic [    NB-1:0]        commit_hit;
  logic [ R-1:0][NB-1:0]    writeback_hit;
  logic [    NB-1:0]        writeback_any;
  logic [    NB-1:0]        due_banks;
  logic [ R-1:0][GROUPS-1:0] group_ok;
  logic                     ports_ok;

  always_comb begin
    due_banks = '0;
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        if (due[p].valid) begin
          due_banks[bank_back(due[p].newest, GROUP_W'(k))] = 1'b1;
        end
      end
    end

    writeback_any = '0;
    ports_ok      = 1'b1;
    for (int p = 0; p < R; p++) begin
      for (int b = 0; b < NB; b++) begin
        writeback_hit[p][b] = (wb_we[p][b%GROUPS] != '0) && (wb_sel[p][b%GROUPS] == GSEL_W'(b / GROUPS));
      end
      ports_ok      = ports_ok && ((writeback_any & writeback_hit[p]) == '0);
      writeback_any = writeback_any | writeback_hit[p];
      for (int k = 0; k < GROUPS; k++) begin
        group_ok[p][k] = (wb_we[p][k] == '0) ||
            due_banks[BANK_W'(int'(wb_sel[p][k]) * GROUPS + k)];
      end
    end

    for (int b = 0; b < NB; b++) begin
      commit_hit[b] = commit.valid && (commit.bank == BANK_W'(b));
    end
  end

  // ---------------------------------------------------------------------------
  // Issue spacing per message entry
  // ---------------------------------------------------------------------------
  logic [  W_MAX-1:0][SINCE_W-1:0] since_q;
  logic [      R-1:0][SINCE_W-1:0] since;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= {W_MAX{SINCE_MAX}};
    end else begin
      for (int e = 0; e < W_MAX; e++) begin
        logic hit;

        hit = 1'b0;
        for (int p = 0; p < R; p++) begin
          hit = hit || (issue[p].valid && (issue[p].entry == ENTRY_W'(e)));
        end
        if (hit) begin
          since_q[e] <= SINCE_W'(1);
        end else if (since_q[e] != SINCE_MAX) begin
          since_q[e] <= since_q[e] + SINCE_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < R; p++) begin
      since[p] = since_q[issue[p].entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Pair issue
  // ---------------------------------------------------------------------------
  // Processor p issues window index R.m + p, so the row blocks of a pair are
  // one slot apart and read different message entries, and the first visit
  // of a row block, at index W - 1, is on processor (W - 1) mod R.
  localparam int unsigned FIRST_PROCESSOR = (SET_W - 1) % R;

  logic pair_ok;
  logic first_ok;

  always_comb begin
    first_ok = 1'b1;
    for (int p = 0; p < R; p++) begin
      if (issue_req[p].valid && issue_req[p].first && (p != FIRST_PROCESSOR)) begin
        first_ok = 1'b0;
      end
    end

    pair_ok = 1'b1;
    for (int p = 1; p < R; p++) begin
      if (issue_req[p-1].valid && issue_req[p].valid) begin
        pair_ok = pair_ok && (issue_req[p].bank ==
            ((issue_req[p-1].bank == BANK_W'(NB - 1)) ? '0 : issue_req[p-1].bank + BANK_W'(1)));
      end
      if (issue[p-1].valid && issue[p].valid) begin
        pair_ok = pair_ok && (issue[p].entry != issue[p-1].entry);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [R-1:0] result_ok;
  logic [R-1:0] route_ok;
  logic [R-1:0] entry_ok;
  logic [R-1:0] spacing_ok;
  logic         banks_ok;
  logic         apart_ok;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      result_ok[p]  = (wb_req[p].valid == due[p].valid) && (msg_write[p].valid == due[p].valid);
      route_ok[p]   = !wb_req[p].valid ||
          ((wb_req[p].sel == due[p].sel) && (wb_req[p].edges == due[p].edges));
      entry_ok[p]   = !msg_write[p].valid || (msg_write[p].entry == due[p].entry);
      spacing_ok[p] = !issue[p].valid || (since[p] >= SINCE_W'(D));
    end
    banks_ok = &group_ok;
    apart_ok = (commit_hit & writeback_any) == '0;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_writeback_per_issue : assert (&result_ok);
      a_writeback_route : assert (&route_ok);
      a_writeback_banks : assert (banks_ok);
      a_writeback_ports_apart : assert (ports_ok);
      a_message_entry : assert (&entry_ok);
      a_commit_apart : assert (apart_ok);
      a_entry_spacing : assert (&spacing_ok);
      a_pair_issue : assert (pair_ok);
      a_first_visit : assert (first_ok);
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_writeback_per_issue :
  assert property (@(posedge clk) disable iff (!rst_n) &result_ok)
  else $error("write-back or message write without its issue %0d cycles before, %b", LAG, result_ok);

  a_writeback_route :
  assert property (@(posedge clk) disable iff (!rst_n) &route_ok)
  else $error("write-back selects or edges unlike its issue, %b", route_ok);

  a_writeback_banks :
  assert property (@(posedge clk) disable iff (!rst_n) banks_ok)
  else $error("write-back outside the banks of its row blocks, groups %b", group_ok);

  a_writeback_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ports_ok)
  else $error("two write-back ports on one bank");

  a_message_entry :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok)
  else $error("message write to another entry than its issue read, %b", entry_ok);

  a_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) apart_ok)
  else $error("commit and write-back on one bank, mask %b", commit_hit & writeback_any);

  a_entry_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) &spacing_ok)
  else $error("entry issued fewer than %0d cycles after its previous issue, %b", D, spacing_ok);

  a_pair_issue :
  assert property (@(posedge clk) disable iff (!rst_n) pair_ok)
  else $error("row blocks of a pair not adjacent or on one message entry");

  a_first_visit :
  assert property (@(posedge clk) disable iff (!rst_n) first_ok)
  else $error("first visit of a row block on another processor than %0d", FIRST_PROCESSOR);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
