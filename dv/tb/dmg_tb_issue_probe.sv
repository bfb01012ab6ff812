// =============================================================================
// dmg_tb_issue_probe.sv : valid issues of each row processor
// =============================================================================

`timescale 1ns / 1ps

// The only internal names that the testbench reads. They resolve upward from
// the testbench top, so the probe is bound in only where the RTL is built.
module dmg_tb_issue_probe #(
  parameter int ROWS = 2
) (
  input logic  clk,
  input logic  rst_n,
  dmg_issue_if issue
);

  initial issue.probed = 1'b1;

  // Counted mid-cycle while the design is out of reset
  for (genvar p = 0; p < ROWS; p++) begin : g_row
    always @(negedge clk)
      if (rst_n === 1'b1 && u_dut.u_core.g_processor[p].u_row_processor.issue.valid === 1'b1)
        issue.count[p]++;
  end

endmodule

bind dmg_tb_top dmg_tb_issue_probe #(
  .ROWS (dmg_tb_pkg::BUILD_R)
) u_issue_probe (
  .clk   (clk),
  .rst_n (ctl_if.rst_n),
  .issue (issue_if)
);
