// =============================================================================
// dmg_lb_top.sv : loopback bench, transmitter to far decoder over a line model
// =============================================================================

`timescale 1ns / 1ps

module dmg_lb_top;
  import dmg_model_pkg::*;
  import dmg_tb_pkg::*;
  import dmg_lb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  initial begin
    #1;
    tx_ctl.rst_n  <= 1'b0;
    far_ctl.rst_n <= 1'b0;
  end

  dmg_ctl_if                     tx_ctl      (clk);
  dmg_ctl_if                     far_ctl     (clk);
  dmg_apb_if                     tx_apb_if   (clk);
  dmg_apb_if                     far_apb_if  (clk);
  dmg_info_if  #(INFO_LANES)     info_if     (clk);
  dmg_coded_if #(LANES)          coded_if    (clk);
  dmg_line_if  #(LANES)          tx_line_if  (clk);
  dmg_out_if   #(INFO_LANES)     tx_hard_if  (clk);
  dmg_line_if  #(LANES)          far_line_if (clk);
  dmg_out_if   #(OUT_WIDTH)      far_out_if  (clk);
`ifdef DMG_VARIANT_A
  dmg_info_if  #(INFO_LANES)     far_info_if (clk);
  dmg_coded_if #(LANES)          far_coded_if(clk);
`endif

  // ---------------------------------------------------------------------------
  // Transmitter
  // ---------------------------------------------------------------------------
  // The RTL of variant A with DMG_LB_TX_RTL, the behavioural stand-in without
`ifdef DMG_LB_TX_RTL
  dmg_codec_top u_tx (
`else
  dmg_lb_standin_tx u_tx (
`endif
    .clk           (clk),
    .rst_n         (tx_ctl.rst_n),
    .s_line_tvalid (tx_line_if.tvalid),
    .s_line_tdata  (tx_line_if.tdata),
    .s_line_tuser  (tx_line_if.tuser),
    .s_line_tlast  (tx_line_if.tlast),
    .apb_psel      (tx_apb_if.psel),
    .apb_penable   (tx_apb_if.penable),
    .apb_pwrite    (tx_apb_if.pwrite),
    .apb_paddr     (tx_apb_if.paddr),
    .apb_pwdata    (tx_apb_if.pwdata),
    .apb_pstrb     (tx_apb_if.pstrb),
    .apb_pprot     (tx_apb_if.pprot),
    .apb_prdata    (tx_apb_if.prdata),
    .apb_pready    (tx_apb_if.pready),
    .apb_pslverr   (tx_apb_if.pslverr),
    .irq           (tx_ctl.irq),
    .m_hard_tvalid (tx_hard_if.tvalid),
    .m_hard_tdata  (tx_hard_if.tdata),
    .m_hard_tuser  (tx_hard_if.tuser),
    .m_hard_tlast  (tx_hard_if.tlast),
    .s_info_tvalid (info_if.tvalid),
    .s_info_tready (info_if.tready),
    .s_info_tdata  (info_if.tdata),
    .s_info_tlast  (info_if.tlast),
    .m_coded_tvalid(coded_if.tvalid),
    .m_coded_tdata (coded_if.tdata),
    .m_coded_tuser (coded_if.tuser),
    .m_coded_tlast (coded_if.tlast)
  );

  // ---------------------------------------------------------------------------
  // Far decoder
  // ---------------------------------------------------------------------------
  // Variant A with DMG_VARIANT_A, variant B without
`ifdef DMG_VARIANT_A
  dmg_codec_top u_far (
    .clk           (clk),
    .rst_n         (far_ctl.rst_n),
    .s_line_tvalid (far_line_if.tvalid),
    .s_line_tdata  (far_line_if.tdata),
    .s_line_tuser  (far_line_if.tuser),
    .s_line_tlast  (far_line_if.tlast),
    .apb_psel      (far_apb_if.psel),
    .apb_penable   (far_apb_if.penable),
    .apb_pwrite    (far_apb_if.pwrite),
    .apb_paddr     (far_apb_if.paddr),
    .apb_pwdata    (far_apb_if.pwdata),
    .apb_pstrb     (far_apb_if.pstrb),
    .apb_pprot     (far_apb_if.pprot),
    .apb_prdata    (far_apb_if.prdata),
    .apb_pready    (far_apb_if.pready),
    .apb_pslverr   (far_apb_if.pslverr),
    .irq           (far_ctl.irq),
    .m_hard_tvalid (far_out_if.tvalid),
    .m_hard_tdata  (far_out_if.tdata),
    .m_hard_tuser  (far_out_if.tuser),
    .m_hard_tlast  (far_out_if.tlast),
    .s_info_tvalid (far_info_if.tvalid),
    .s_info_tready (far_info_if.tready),
    .s_info_tdata  (far_info_if.tdata),
    .s_info_tlast  (far_info_if.tlast),
    .m_coded_tvalid(far_coded_if.tvalid),
    .m_coded_tdata (far_coded_if.tdata),
    .m_coded_tuser (far_coded_if.tuser),
    .m_coded_tlast (far_coded_if.tlast)
  );
`else
  dmg_rx_top u_far (
    .clk           (clk),
    .rst_n         (far_ctl.rst_n),
    .s_line_tvalid (far_line_if.tvalid),
    .s_line_tdata  (far_line_if.tdata),
    .s_line_tuser  (far_line_if.tuser),
    .s_line_tlast  (far_line_if.tlast),
    .apb_psel      (far_apb_if.psel),
    .apb_penable   (far_apb_if.penable),
    .apb_pwrite    (far_apb_if.pwrite),
    .apb_paddr     (far_apb_if.paddr),
    .apb_pwdata    (far_apb_if.pwdata),
    .apb_pstrb     (far_apb_if.pstrb),
    .apb_pprot     (far_apb_if.pprot),
    .apb_prdata    (far_apb_if.prdata),
    .apb_pready    (far_apb_if.pready),
    .apb_pslverr   (far_apb_if.pslverr),
    .irq           (far_ctl.irq),
    .m_soft_tvalid (far_out_if.tvalid),
    .m_soft_tdata  (far_out_if.tdata),
    .m_soft_tuser  (far_out_if.tuser),
    .m_soft_tlast  (far_out_if.tlast)
  );
`endif

  // ---------------------------------------------------------------------------
  // Output protocol of the far decoder
  // ---------------------------------------------------------------------------
  dmg_tb_stream_check #(
    .BEATS      (OUT_BEATS),
    .TAIL_BEATS (OUT_TAIL)
  ) u_stream_check (
    .clk    (clk),
    .rst_n  (far_ctl.rst_n),
    .tvalid (far_out_if.tvalid),
    .tuser  (far_out_if.tuser),
    .tlast  (far_out_if.tlast),
    .irq    (far_ctl.irq)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    dmg_lb_env  env;
    dmg_lb_test test;
    string      name;
    int         failed;

    if (!$value$plusargs("TEST=%s", name)) name = "lb_pauses";
    dmg_tb_log::test_name  = name;
    dmg_tb_log::fail_limit = dmg_tb_test::plusarg("MAX_FAILS", 1);

    env = new(tx_ctl, far_ctl, tx_apb_if, far_apb_if, info_if, coded_if, far_line_if, far_out_if);
`ifdef DMG_VARIANT_A
    env.scoreboard.info  = far_info_if;
    env.scoreboard.coded = far_coded_if;
`endif
    test = make_lb_test(name, env);
    $display("test %s, seed %0d, M = %0d, transmitter %s, far decoder variant %s", name,
             $get_initial_random_seed(), M,
`ifdef DMG_LB_TX_RTL
             "dmg_codec_top",
`else
             "stand-in",
`endif
             FAR_VARIANT_A ? "A" : "B");

    if (test == null) begin
      dmg_tb_log::fail($sformatf("no loopback test named %s", name));
    end else if (env.stimulus.load_plusarg()) begin
      env.configure_line();
      env.start();
      test.run();
    end

    failed = dmg_tb_log::failed + u_stream_check.failures;
    $display("%0d passed, %0d failed", dmg_tb_log::passed, failed);
    $finish;
  end

  // The transmitter's own line input stays idle
  initial begin
    tx_line_if.tvalid = 1'b0;
    tx_line_if.tdata  = '0;
    tx_line_if.tuser  = '0;
    tx_line_if.tlast  = 1'b0;
  end

endmodule
