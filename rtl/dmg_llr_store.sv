// =============================================================================
// dmg_llr_store.sv : window posterior banks in flops
// =============================================================================

module dmg_llr_store
  import dmg_pkg::*;
#(
    parameter type commit_t    = dmg_pkg::commit_t,
    parameter type position_t  = dmg_pkg::position_t,
    parameter type group_sel_t = dmg_pkg::group_sel_t,
    parameter type group_hot_t = dmg_pkg::group_hot_t,
    parameter type bank_hot_t  = dmg_pkg::bank_hot_t
) (
    input logic clk,
    // Qualifies the checks only, the store keeps no control state
    input logic rst_n,

    // Commit
    input commit_t commit,

    // Issue read of each processor, the binary select for the checks only
    input  group_sel_t [R-1:0]                              issue_sel,
    input  group_hot_t [R-1:0]                              issue_hot,
    output post_t      [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] issue_data,

    // Write-back read-modify-write of each processor, the same, enables by lane run
    input  group_sel_t [R-1:0]                              wb_sel,
    input  group_hot_t [R-1:0]                              wb_hot,
    output post_t      [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_data,
    input  group_hot_t [R-1:0]                              wb_enable,
    input  post_t      [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata,

    // Exit read, the binary bank for the checks only
    input  logic      [BANK_W-1:0] exit_bank,
    input  bank_hot_t              exit_hot,
    output position_t              exit_data
);

  typedef position_t [GROUP_BANKS-1:0] group_banks_t;
  typedef logic [COLS-1:0][COPIES-1:0][GROUP_BANKS-1:0] lane_hot_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // One-hot read of a group, each lane run behind its own select copy
  function automatic position_t read_group(input group_banks_t banks, input lane_hot_t hot);
    position_t result;
    result = '0;
    for (int s = 0; s < GROUP_BANKS; s++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          if (hot[c][n/COPY_LANES][s]) begin
            result[c][n] = result[c][n] | banks[s][c][n];
          end
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  group_banks_t                                       group_bank[GROUPS];
  logic         [NB-1:0][COLS-1:0][COPIES-1:0][R-1:0] wb_hit;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    localparam int unsigned GROUP = b % GROUPS;
    localparam int unsigned SEL = b / GROUPS;

    for (genvar c = 0; c < COLS; c++) begin : g_col
      post_t [M-1:0] column_q;
      post_t [M-1:0] column_wdata;

      // No two ports write one bank in a cycle, so port 0 needs no select
      for (genvar r = 0; r < COPIES; r++) begin : g_run
        for (genvar p = 0; p < R; p++) begin : g_port
          assign wb_hit[b][c][r][p] = wb_enable[p][GROUP][c][r][SEL];
        end

        always_comb begin
          column_wdata[r*COPY_LANES+:COPY_LANES] = wb_wdata[0][GROUP][c][r*COPY_LANES+:COPY_LANES];
          for (int p = 1; p < R; p++) begin
            if (wb_hit[b][c][r][p]) begin
              column_wdata[r*COPY_LANES+:COPY_LANES] = wb_wdata[p][GROUP][c][r*COPY_LANES+:COPY_LANES];
            end
          end
        end
      end

      // No reset on the posteriors. Reset leaves the store alone, and every
      // bank is committed before an issue, write-back or exit reads it.
      always_ff @(posedge clk) begin
        for (int r = 0; r < COPIES; r++) begin
          if (commit.hot[c][r][b]) begin
            column_q[r*COPY_LANES+:COPY_LANES] <= commit.post[c][r*COPY_LANES+:COPY_LANES];
          end else if (wb_hit[b][c][r] != '0) begin
            column_q[r*COPY_LANES+:COPY_LANES] <= column_wdata[r*COPY_LANES+:COPY_LANES];
          end
        end
      end

      assign group_bank[GROUP][SEL][c] = column_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  lane_hot_t [GROUPS-1:0] exit_group_hot;
  position_t [GROUPS-1:0] exit_group_data;

  // Bank b is select b / GROUPS of group b mod GROUPS
  for (genvar b = 0; b < NB; b++) begin : g_exit_hot
    for (genvar c = 0; c < COLS; c++) begin : g_col
      for (genvar r = 0; r < COPIES; r++) begin : g_run
        assign exit_group_hot[b%GROUPS][c][r][b/GROUPS] = exit_hot[c][r][b];
      end
    end
  end

  for (genvar k = 0; k < GROUPS; k++) begin : g_read
    for (genvar p = 0; p < R; p++) begin : g_port
      assign issue_data[p][k] = read_group(group_bank[k], issue_hot[p][k]);
      assign wb_data[p][k]    = read_group(group_bank[k], wb_hot[p][k]);
    end
    assign exit_group_data[k] = read_group(group_bank[k], exit_group_hot[k]);
  end

  always_comb begin
    exit_data = '0;
    for (int k = 0; k < GROUPS; k++) begin
      exit_data = exit_data | exit_group_data[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam post_t POST_FLOOR = post_t'(-POST_MAX - 1);

  logic       [NB-1:0]                       wb_bank_hit;
  logic       [NB-1:0]                       wb_bank_shared;
  logic       [NB-1:0]                       commit_hit;
  logic                                      commit_hot_ok;
  logic                                      exit_hot_ok;
  logic                                      commit_bank_ok;
  logic                                      commit_floor;
  logic                                      exit_bank_ok;
  logic       [ R-1:0][GROUPS-1:0]           issue_sel_ok;
  logic       [ R-1:0][GROUPS-1:0]           issue_hot_ok;
  logic       [ R-1:0][GROUPS-1:0]           wb_sel_ok;
  logic       [ R-1:0][GROUPS-1:0]           wb_hot_ok;
  logic       [ R-1:0][GROUPS-1:0][COLS-1:0] wb_bad;
  group_hot_t                                hot_want;

  // Issue and exit selects come without a valid, so an unknown select is
  // left to the datapath and only a known select is range checked.
  always_comb begin
    commit_bank_ok = !$isunknown(commit.bank) && (int'(commit.bank) < NB);
    exit_bank_ok   = $isunknown(exit_bank) || (int'(exit_bank) < NB);
    exit_hot_ok    = $isunknown(exit_bank) || (exit_hot == bank_hot(exit_bank));
    for (int p = 0; p < R; p++) begin
      hot_want = group_hot(issue_sel[p]);
      for (int k = 0; k < GROUPS; k++) begin
        issue_sel_ok[p][k] = $isunknown(issue_sel[p][k]) || (int'(issue_sel[p][k]) < GROUP_BANKS);
        issue_hot_ok[p][k] = $isunknown(issue_sel[p][k]) || (issue_hot[p][k] == hot_want[k]);
      end
      hot_want = group_hot(wb_sel[p]);
      for (int k = 0; k < GROUPS; k++) begin
        wb_sel_ok[p][k] = !$isunknown(wb_sel[p][k]) && (int'(wb_sel[p][k]) < GROUP_BANKS);
        wb_hot_ok[p][k] = wb_hot[p][k] == hot_want[k];
      end
    end
    commit_hot_ok = commit.hot == (commit.valid ? bank_hot(commit.bank) : '0);
    for (int b = 0; b < NB; b++) begin
      wb_bank_hit[b]    = 1'b0;
      wb_bank_shared[b] = 1'b0;
      commit_hit[b]     = 1'b0;
      for (int p = 0; p < R; p++) begin
        logic port_hit;

        port_hit = 1'b0;
        for (int c = 0; c < COLS; c++) begin
          for (int r = 0; r < COPIES; r++) begin
            port_hit = port_hit || wb_hit[b][c][r][p];
          end
        end
        wb_bank_shared[b] = wb_bank_shared[b] || (wb_bank_hit[b] && port_hit);
        wb_bank_hit[b]    = wb_bank_hit[b] || port_hit;
      end
      for (int c = 0; c < COLS; c++) begin
        for (int r = 0; r < COPIES; r++) begin
          commit_hit[b] = commit_hit[b] || commit.hot[c][r][b];
        end
      end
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
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          wb_bad[p][k][c] = $isunknown(wb_wdata[p][k][c]);
          for (int n = 0; n < M; n++) begin
            if (wb_wdata[p][k][c][n] == POST_FLOOR) begin
              wb_bad[p][k][c] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Checked in reset too, because the sources must hold their valids low
  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !commit.valid && (wb_enable == '0))
  else $error("store written during reset");

  a_commit_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> commit_bank_ok)
  else $error("commit bank %0d out of range", commit.bank);

  a_commit_hot :
  assert property (@(posedge clk) disable iff (!rst_n) commit_hot_ok)
  else $error("one-hot commit select unlike commit bank %0d", commit.bank);

  a_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> !commit_floor)
  else $error("commit of bank %0d holds -128", commit.bank);

  a_commit_wb_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_hit & wb_bank_hit) == '0)
  else $error("commit and write-back on one bank, mask %b", commit_hit & wb_bank_hit);

  a_wb_ports_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) wb_bank_shared == '0)
  else $error("two write-back ports on one bank, mask %b", wb_bank_shared);

  a_exit_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) exit_bank_ok)
  else $error("exit bank %0d out of range", exit_bank);

  a_exit_hot :
  assert property (@(posedge clk) disable iff (!rst_n) exit_hot_ok)
  else $error("one-hot exit select unlike exit bank %0d", exit_bank);

  for (genvar p = 0; p < R; p++) begin : g_check_port
    for (genvar k = 0; k < GROUPS; k++) begin : g_check_group
      a_issue_sel_range :
      assert property (@(posedge clk) disable iff (!rst_n) issue_sel_ok[p][k])
      else $error("issue select %0d of port %0d group %0d out of range", issue_sel[p][k], p, k);

      a_issue_hot :
      assert property (@(posedge clk) disable iff (!rst_n) issue_hot_ok[p][k])
      else
        $error(
            "one-hot issue select of port %0d group %0d unlike select %0d", p, k, issue_sel[p][k]
        );

      a_wb_sel_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        (wb_enable[p][k] != '0) |-> wb_sel_ok[p][k])
      else $error("write-back select %0d of port %0d group %0d out of range", wb_sel[p][k], p, k);

      a_wb_hot :
      assert property (@(posedge clk) disable iff (!rst_n)
        (wb_enable[p][k] != '0) |-> wb_hot_ok[p][k])
      else
        $error(
            "one-hot write-back select of port %0d group %0d unlike select %0d", p, k, wb_sel[p][k]
        );

      for (genvar c = 0; c < COLS; c++) begin : g_check_col
        // A port writes only the bank that its read-modify-write reads
        a_wb_enable_read :
        assert property (@(posedge clk) disable iff (!rst_n)
          (wb_enable[p][k][c] == '0) || (wb_enable[p][k][c] == wb_hot[p][k][c]))
        else
          $error(
              "write-back enables of port %0d group %0d column %0d off the read select %0d",
              p,
              k,
              c,
              wb_sel[p][k]
          );

        a_wb_range :
        assert property (@(posedge clk) disable iff (!rst_n)
          (wb_enable[p][k][c] != '0) |-> !wb_bad[p][k][c])
        else $error("write-back of port %0d group %0d column %0d holds -128 or X", p, k, c);
      end
    end
  end
`endif

endmodule
