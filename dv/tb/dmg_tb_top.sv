// =============================================================================
// dmg_tb_top.sv : top-level testbench of the codec
// =============================================================================

`timescale 1ns / 1ps

module dmg_tb_top;
  import dmg_model_pkg::*;
  import dmg_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  initial #1 ctl_if.rst_n <= 1'b0;

  dmg_ctl_if                   ctl_if  (clk);
  dmg_line_if  #(LANES)        line_if (clk);
  dmg_apb_if                   apb_if  (clk);
  dmg_out_if   #(OUT_WIDTH)    out_if  (clk);
  dmg_issue_if                 issue_if(clk);
`ifdef DMG_VARIANT_A
  dmg_info_if  #(HARD_LANES)   info_if (clk);
  dmg_coded_if #(LANES)        coded_if(clk);
`endif

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
`ifdef DMG_VARIANT_A
  dmg_codec_top u_dut (
    .clk           (clk),
    .rst_n         (ctl_if.rst_n),
    .s_line_tvalid (line_if.tvalid),
    .s_line_tdata  (line_if.tdata),
    .s_line_tuser  (line_if.tuser),
    .s_line_tlast  (line_if.tlast),
    .apb_psel      (apb_if.psel),
    .apb_penable   (apb_if.penable),
    .apb_pwrite    (apb_if.pwrite),
    .apb_paddr     (apb_if.paddr),
    .apb_pwdata    (apb_if.pwdata),
    .apb_pstrb     (apb_if.pstrb),
    .apb_pprot     (apb_if.pprot),
    .apb_prdata    (apb_if.prdata),
    .apb_pready    (apb_if.pready),
    .apb_pslverr   (apb_if.pslverr),
    .irq           (ctl_if.irq),
    .m_hard_tvalid (out_if.tvalid),
    .m_hard_tdata  (out_if.tdata),
    .m_hard_tuser  (out_if.tuser),
    .m_hard_tlast  (out_if.tlast),
    .s_info_tvalid (info_if.tvalid),
    .s_info_tready (info_if.tready),
    .s_info_tdata  (info_if.tdata),
    .s_info_tlast  (info_if.tlast),
    .m_coded_tvalid(coded_if.tvalid),
    .m_coded_tdata (coded_if.tdata),
    .m_coded_tuser (coded_if.tuser),
    .m_coded_tlast (coded_if.tlast)
  );
`else
  dmg_rx_top u_dut (
    .clk           (clk),
    .rst_n         (ctl_if.rst_n),
    .s_line_tvalid (line_if.tvalid),
    .s_line_tdata  (line_if.tdata),
    .s_line_tuser  (line_if.tuser),
    .s_line_tlast  (line_if.tlast),
    .apb_psel      (apb_if.psel),
    .apb_penable   (apb_if.penable),
    .apb_pwrite    (apb_if.pwrite),
    .apb_paddr     (apb_if.paddr),
    .apb_pwdata    (apb_if.pwdata),
    .apb_pstrb     (apb_if.pstrb),
    .apb_pprot     (apb_if.pprot),
    .apb_prdata    (apb_if.prdata),
    .apb_pready    (apb_if.pready),
    .apb_pslverr   (apb_if.pslverr),
    .irq           (ctl_if.irq),
    .m_soft_tvalid (out_if.tvalid),
    .m_soft_tdata  (out_if.tdata),
    .m_soft_tuser  (out_if.tuser),
    .m_soft_tlast  (out_if.tlast)
  );
`endif

  // ---------------------------------------------------------------------------
  // Output protocol
  // ---------------------------------------------------------------------------
  dmg_tb_stream_check #(
    .BEATS      (OUT_BEATS),
    .TAIL_BEATS (OUT_TAIL)
  ) u_stream_check (
    .clk     (clk),
    .rst_n   (ctl_if.rst_n),
    .tvalid  (out_if.tvalid),
    .tuser   (out_if.tuser),
    .tlast   (out_if.tlast),
    .irq     (ctl_if.irq),
    .quarters(out_if.quarters),
    .beats   (out_if.beats)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    dmg_tb_env  env;
    dmg_tb_test test;
    string      name;
    string      out_dir;
    int         failed;

    if (!$value$plusargs("TEST=%s", name)) name = "t1_smoke";
    dmg_tb_log::test_name  = name;
    dmg_tb_log::fail_limit = dmg_tb_test::plusarg("MAX_FAILS", 1);
    dmg_tb_set::z_random   = dmg_tb_test::plusarg("ZRANDOM", 0) != 0;
    dmg_tb_set::es_random  = dmg_tb_test::plusarg("ESRANDOM", 0) != 0;
    dmg_tb_set::pm_random  = dmg_tb_test::plusarg("PMRANDOM", 0) != 0;

    env = new(ctl_if, line_if, apb_if, out_if);
    env.es      = new(issue_if, env.scoreboard.model, env.coverage);
    env.line.es = env.es;
`ifdef DMG_VARIANT_A
    env.scoreboard.info  = info_if;
    env.scoreboard.coded = coded_if;
    if (!$value$plusargs("OUT=%s", out_dir)) begin
      dmg_tb_log::fail("variant A runs need +OUT for the coded frame dumps");
      out_dir = ".";
    end
    env.codec = new(ctl_if, info_if, coded_if, out_if, env.line, env.stimulus, env.coverage, out_dir);
`ifndef DMG_TB_GATES
    env.codec.coded.parity = u_parity_if;
`endif
`endif
    test = make_test(name, env);
    $display("test %s, seed %0d, M = %0d, variant %s", name, $get_initial_random_seed(), M,
             VARIANT_A ? "A" : "B");

    if (test == null) begin
      dmg_tb_log::fail($sformatf("no test named %s", name));
    end else if (env.stimulus.load_plusarg()) begin
      env.start();
      test.run();
      env.coverage.report();
    end

    failed = dmg_tb_log::failed + u_stream_check.failures;
    $display("%0d passed, %0d failed", dmg_tb_log::passed, failed);
`ifdef VERILATOR
    // With an error limit Verilator carries on past $error and exits 0
    if (failed != 0) $fatal(1, "%0d checks failed", failed);
`endif
    $finish;
  end

endmodule
