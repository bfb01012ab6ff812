// =============================================================================
// dmg_tb_parity_probe.sv : full parity columns of the encoder
// =============================================================================

`timescale 1ns / 1ps

// The probe empties the queue of dmg_parity_if while the encoder is in
// reset, because a reset drops the positions whose columns are waiting.
// The encoder's names are given in the bind lines below, which resolve them
// in the testbench top, so the probe is bound in only where the RTL encoder
// is built.
module dmg_tb_parity_probe (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  wrap,
  input logic                  active,
  input dmg_pkg::quarter_t     quarter,
  input logic [dmg_pkg::M-1:0] parity,
  dmg_parity_if                probe
);

  initial probe.probed = 1'b1;

  // A position moves to the output in the last cycle of its parity slot,
  // one clock before its first information beat shows at the port
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      probe.column.delete();
    end else if (wrap === 1'b1 && active === 1'b1) begin
      bit [dmg_pkg::M-1:0] column;
      column = '0;
      for (int n = 0; n < int'(dmg_pkg::size_of(quarter)); n++) begin
        column[n] = parity[n];
      end
      probe.column.push_back(column);
    end
  end

endmodule

// The codec testbench is built with DMG_VARIANT_A and the loopback bench
// without it, and each list binds only into its own top.
`ifdef DMG_VARIANT_A

bind dmg_tb_top dmg_parity_if #(dmg_pkg::M) u_parity_if ();

bind dmg_tb_top dmg_tb_parity_probe u_parity_probe (
  .clk     (clk),
  .rst_n   (ctl_if.rst_n),
  .wrap    (u_dut.u_encoder.wrap),
  .active  (u_dut.u_encoder.active_q),
  .quarter (u_dut.u_encoder.send_quarter_q),
  .parity  (u_dut.u_encoder.parity_q),
  .probe   (u_parity_if)
);

`else

// Transmitter of the loopback bench
bind dmg_lb_top dmg_parity_if #(dmg_pkg::M) u_parity_if ();

bind dmg_lb_top dmg_tb_parity_probe u_parity_probe (
  .clk     (clk),
  .rst_n   (tx_ctl.rst_n),
  .wrap    (u_tx.u_encoder.wrap),
  .active  (u_tx.u_encoder.active_q),
  .quarter (u_tx.u_encoder.send_quarter_q),
  .parity  (u_tx.u_encoder.parity_q),
  .probe   (u_parity_if)
);

`endif
