// =============================================================================
// dmg_mutant_miter_88.sv : delta write-back against its mutant 88
// =============================================================================

module dmg_mutant_miter_88
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input issue_t  [R-1:0]                              issue,
    input wb_req_t [R-1:0]                              req,
    input post_t   [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_data
);

  // Original outputs
  group_sel_t   [R-1:0]                              gold_sel;
  group_hot_t   [R-1:0]                              gold_hot;
  logic         [R-1:0][GROUPS-1:0][COLS-1:0]        gold_we;
  group_hot_t   [R-1:0]                              gold_enable;
  post_t        [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] gold_wdata;
  visit_flags_t [R-1:0]                              gold_flags;

  // Mutant outputs
  group_sel_t   [R-1:0]                              mut_sel;
  group_hot_t   [R-1:0]                              mut_hot;
  logic         [R-1:0][GROUPS-1:0][COLS-1:0]        mut_we;
  group_hot_t   [R-1:0]                              mut_enable;
  post_t        [R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] mut_wdata;
  visit_flags_t [R-1:0]                              mut_flags;

  dmg_delta_writeback u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .req      (req),
      .wb_sel   (gold_sel),
      .wb_hot   (gold_hot),
      .wb_data  (wb_data),
      .wb_we    (gold_we),
      .wb_enable(gold_enable),
      .wb_wdata (gold_wdata),
      .flags    (gold_flags)
  );

  dmg_delta_writeback_mut u_mut (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .req      (req),
      .wb_sel   (mut_sel),
      .wb_hot   (mut_hot),
      .wb_data  (wb_data),
      .wb_we    (mut_we),
      .wb_enable(mut_enable),
      .wb_wdata (mut_wdata),
      .flags    (mut_flags)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Every output equal after reset
  always_comb begin
    if (!init_q) begin
      a_sel : assert (gold_sel == mut_sel);
      a_hot : assert (gold_hot == mut_hot);
      a_we : assert (gold_we == mut_we);
      a_enable : assert (gold_enable == mut_enable);
      a_wdata : assert (gold_wdata == mut_wdata);
      a_flags : assert (gold_flags == mut_flags);
    end
  end

endmodule
