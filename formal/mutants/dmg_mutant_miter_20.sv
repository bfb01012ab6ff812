// =============================================================================
// dmg_mutant_miter_20.sv : check unit against its mutant 20, outputs equal
// =============================================================================

module dmg_mutant_miter_20
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   load_enable,
    input logic                   first,
    input msg_state_t             state,
    input post_t      [EDGES-1:0] lambda,
    input logic       [EDGES-1:0] load_present,

    input logic             sort_enable,
    input logic [EDGES-1:0] sort_present,

    input logic [EDGES-1:0] update_present
);

  // Original outputs
  logic                   gold_read_unsat;
  delta_t     [EDGES-1:0] gold_delta;
  msg_state_t             gold_state_new;

  // Mutant outputs
  logic                   mut_read_unsat;
  delta_t     [EDGES-1:0] mut_delta;
  msg_state_t             mut_state_new;

  dmg_check_unit u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_enable   (load_enable),
      .first         (first),
      .state         (state),
      .lambda        (lambda),
      .load_present  (load_present),
      .read_unsat    (gold_read_unsat),
      .sort_enable   (sort_enable),
      .sort_present  (sort_present),
      .update_present(update_present),
      .delta         (gold_delta),
      .state_new     (gold_state_new)
  );

  dmg_check_unit_mut u_mut (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_enable   (load_enable),
      .first         (first),
      .state         (state),
      .lambda        (lambda),
      .load_present  (load_present),
      .read_unsat    (mut_read_unsat),
      .sort_enable   (sort_enable),
      .sort_present  (sort_present),
      .update_present(update_present),
      .delta         (mut_delta),
      .state_new     (mut_state_new)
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
      a_read_unsat : assert (gold_read_unsat == mut_read_unsat);
      a_delta : assert (gold_delta == mut_delta);
      a_state_new : assert (gold_state_new == mut_state_new);
    end
  end

endmodule
