// =============================================================================
// dmg_gls_bind.sv : gate-level checks bound into the testbench top
// =============================================================================

// Variant B has no encoder ports, so their checks see them idle
`ifdef DMG_VARIANT_A
`define DMG_GLS_VARIANT_A    1'b1
`define DMG_GLS_INFO_TREADY  info_if.tready
`define DMG_GLS_CODED_TVALID coded_if.tvalid
`define DMG_GLS_CODED_TLAST  coded_if.tlast
`else
`define DMG_GLS_VARIANT_A    1'b0
`define DMG_GLS_INFO_TREADY  1'b0
`define DMG_GLS_CODED_TVALID 1'b0
`define DMG_GLS_CODED_TLAST  1'b0
`endif

bind dmg_tb_top dmg_gls_known_check #(
  .VARIANT_A (`DMG_GLS_VARIANT_A)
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
  .info_tready  (`DMG_GLS_INFO_TREADY),
  .coded_tvalid (`DMG_GLS_CODED_TVALID),
  .coded_tlast  (`DMG_GLS_CODED_TLAST)
);

`undef DMG_GLS_VARIANT_A
`undef DMG_GLS_INFO_TREADY
`undef DMG_GLS_CODED_TVALID
`undef DMG_GLS_CODED_TLAST
