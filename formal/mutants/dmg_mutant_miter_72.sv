// =============================================================================
// dmg_mutant_miter_72.sv : sequencer against its mutant 72, outputs equal
// =============================================================================

module dmg_mutant_miter_72
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input grid_t     grid,
    input slot_tag_t tag,
    input logic      idle,
    input cfg_t      applied,

    input logic [CONTEXTS-1:0][I_W-1:0] ctx_iter
);

  // Original outputs, one issue request per row processor
  issue_req_t  [R-1:0] gold_issue_req;
  settle_req_t [R-1:0] gold_settle_req;
  exit_req_t          gold_exit_req;
  bank_hot_t          gold_exit_hot;

  // Mutant outputs
  issue_req_t  [R-1:0] mut_issue_req;
  settle_req_t [R-1:0] mut_settle_req;
  exit_req_t          mut_exit_req;
  bank_hot_t          mut_exit_hot;

  dmg_sequencer u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .tag       (tag),
      .idle      (idle),
      .applied   (applied),
      .ctx_iter  (ctx_iter),
      .issue_req (gold_issue_req),
      .settle_req(gold_settle_req),
      .exit_req  (gold_exit_req),
      .exit_hot  (gold_exit_hot)
  );

  dmg_sequencer_mut u_mut (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .tag       (tag),
      .idle      (idle),
      .applied   (applied),
      .ctx_iter  (ctx_iter),
      .issue_req (mut_issue_req),
      .settle_req(mut_settle_req),
      .exit_req  (mut_exit_req),
      .exit_hot  (mut_exit_hot)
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
      a_issue_req : assert (gold_issue_req == mut_issue_req);
      a_settle_req : assert (gold_settle_req == mut_settle_req);
      a_exit_req : assert (gold_exit_req == mut_exit_req);
      a_exit_hot : assert (gold_exit_hot == mut_exit_hot);
    end
  end

endmodule
