// =============================================================================
// dmg_llr_store.sv : window posterior banks in flops
// =============================================================================

module dmg_llr_store
  import dmg_pkg::*;
#(
    parameter type commit_t    = dmg_pkg::commit_t,
    parameter type position_t  = dmg_pkg::position_t,
    parameter type group_sel_t = dmg_pkg::group_sel_t
) (
    input logic clk,
    // Qualifies the checks only, the store keeps no control state
    input logic rst_n,

    // Commit
    input commit_t commit,

    // Issue read
    input  group_sel_t                               issue_sel,
    output post_t      [GROUPS-1:0][COLS-1:0][M-1:0] issue_data,

    // Write-back read-modify-write
    input  group_sel_t                               wb_sel,
    output post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_data,
    input  logic       [GROUPS-1:0][COLS-1:0]        wb_we,
    input  post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata,

    // Exit read
    input  logic      [BANK_W-1:0] exit_bank,
    output position_t              exit_data
);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  position_t                    bank_data  [    NB];
  position_t                    group_bank [GROUPS] [GROUP_BANKS];
  logic      [NB-1:0]           commit_hit;
  logic      [NB-1:0][COLS-1:0] wb_hit;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam int unsigned GROUP = b % GROUPS;
    localparam int unsigned SEL = b / GROUPS;

    assign commit_hit[b] = commit.valid && (commit.bank == BANK_W'(b));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      post_t [M-1:0] column_q;

      assign wb_hit[b][c] = wb_we[GROUP][c] && (wb_sel[GROUP] == GSEL_W'(SEL));

      // No reset on the posteriors. Reset leaves the store alone, and every
      // bank is committed before an issue, write-back or exit reads it.
      always_ff @(posedge clk) begin
        if (commit_hit[b]) begin
          column_q <= commit.post[c];
        end else if (wb_hit[b][c]) begin
          column_q <= wb_wdata[GROUP][c];
        end
      end

      assign bank_data[b][c]           = column_q;
      assign group_bank[GROUP][SEL][c] = column_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Group reads
  // ---------------------------------------------------------------------------
  always_comb begin
    foreach (issue_data[k]) begin
      issue_data[k] = group_bank[k][0];
      wb_data[k]    = group_bank[k][0];
    end
    foreach (group_bank[k, s]) begin
      if (issue_sel[k] == GSEL_W'(s)) begin
        issue_data[k] = group_bank[k][s];
      end
      if (wb_sel[k] == GSEL_W'(s)) begin
        wb_data[k] = group_bank[k][s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exit read
  // ---------------------------------------------------------------------------
  always_comb begin
    exit_data = bank_data[0];
    foreach (bank_data[b]) begin
      if (exit_bank == BANK_W'(b)) begin
        exit_data = bank_data[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam post_t POST_FLOOR = post_t'(-POST_MAX - 1);

  logic [    NB-1:0]           wb_bank_hit;
  logic                        commit_bank_ok;
  logic                        commit_floor;
  logic                        exit_bank_ok;
  logic [GROUPS-1:0]           issue_sel_ok;
  logic [GROUPS-1:0]           wb_sel_ok;
  logic [GROUPS-1:0][COLS-1:0] wb_bad;

  // Issue and exit selects come without a valid, so an unknown select is
  // left to the datapath and only a known select is range checked.
  always_comb begin
    commit_bank_ok = !$isunknown(commit.bank) && (int'(commit.bank) < NB);
    exit_bank_ok   = $isunknown(exit_bank) || (int'(exit_bank) < NB);
    for (int k = 0; k < GROUPS; k++) begin
      issue_sel_ok[k] = $isunknown(issue_sel[k]) || (int'(issue_sel[k]) < GROUP_BANKS);
      wb_sel_ok[k]    = !$isunknown(wb_sel[k]) && (int'(wb_sel[k]) < GROUP_BANKS);
    end
    for (int b = 0; b < NB; b++) begin
      wb_bank_hit[b] = |wb_hit[b];
    end
  end

  always_comb begin
    commit_floor = 1'b0;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        if (commit.post[c][n] == POST_FLOOR) begin
          commit_floor = 1'b1;
        end
      end
    end
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        wb_bad[k][c] = $isunknown(wb_wdata[k][c]);
        for (int n = 0; n < M; n++) begin
          if (wb_wdata[k][c][n] == POST_FLOOR) begin
            wb_bad[k][c] = 1'b1;
          end
        end
      end
    end
  end

  // Checked in reset too, because the sources must hold their valids low
  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !commit.valid && (wb_we == '0))
  else $error("store written during reset");

  a_commit_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> commit_bank_ok)
  else $error("commit bank %0d out of range", commit.bank);

  a_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> !commit_floor)
  else $error("commit of bank %0d holds -128", commit.bank);

  a_commit_wb_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_hit & wb_bank_hit) == '0)
  else $error("commit and write-back on one bank, mask %b", commit_hit & wb_bank_hit);

  a_exit_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) exit_bank_ok)
  else $error("exit bank %0d out of range", exit_bank);

  for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
    a_issue_sel_range :
    assert property (@(posedge clk) disable iff (!rst_n) issue_sel_ok[k])
    else $error("issue select %0d of group %0d out of range", issue_sel[k], k);

    a_wb_sel_range :
    assert property (@(posedge clk) disable iff (!rst_n) (wb_we[k] != '0) |-> wb_sel_ok[k])
    else $error("write-back select %0d of group %0d out of range", wb_sel[k], k);

    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      a_wb_range :
      assert property (@(posedge clk) disable iff (!rst_n) wb_we[k][c] |-> !wb_bad[k][c])
      else $error("write-back of group %0d column %0d holds -128 or X", k, c);
    end
  end
`endif

endmodule
