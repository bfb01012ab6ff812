// =============================================================================
// dmg_formal_start.sv : proof start in reset
// =============================================================================

module dmg_formal_start (
    // Read only by the proof
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n
    /* verilator lint_on UNUSEDSIGNAL */
);

`ifdef FORMAL
  // Registers start from any value, so the proof starts in reset. The reset
  // may fall again at any later cycle.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
`endif

endmodule
