// =============================================================================
// dmg_gls_bind.sv : gate-level checks bound into the testbench top
// =============================================================================

`ifdef DMG_VARIANT_A
bind dmg_tb_top dmg_gls_known_check #(
  .VARIANT_A (1'b1)
) u_known_check (
  .clk          (clk),
  .rst_n        (ctl_if.rst_n),
  .apb_psel     (apb_if.psel),
  .apb_penable  (apb_if.penable),
  .apb_pready   (apb_if.pready),
  .apb_pslverr  (apb_if.pslverr),
  .irq          (ctl_if.irq),
  .out_tvalid   (out_if.tvalid),
  .out_tlast    (out_if.tlast),
  .info_tready  (info_if.tready),
  .coded_tvalid (coded_if.tvalid),
  .coded_tlast  (coded_if.tlast)
);
`else
bind dmg_tb_top dmg_gls_known_check #(
  .VARIANT_A (1'b0)
) u_known_check (
  .clk          (clk),
  .rst_n        (ctl_if.rst_n),
  .apb_psel     (apb_if.psel),
  .apb_penable  (apb_if.penable),
  .apb_pready   (apb_if.pready),
  .apb_pslverr  (apb_if.pslverr),
  .irq          (ctl_if.irq),
  .out_tvalid   (out_if.tvalid),
  .out_tlast    (out_if.tlast),
  .info_tready  (1'b0),
  .coded_tvalid (1'b0),
  .coded_tlast  (1'b0)
);
`endif
