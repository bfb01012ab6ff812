// =============================================================================
// dmg_lb_top.sv : loopback bench, transmitter to far decoder over a line model
// =============================================================================

`timescale 1ns / 1ps

module dmg_lb_top;
  import dmg_model_pkg::*;
  import dmg_tb_pkg::*;
  import dmg_lb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, far variant and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // Both far tops are built, and the one not selected by +FAR stays in reset
  // with an idle line, so that one build serves every loopback line.
  bit far_a = far_variant_a();

  // Quarters of the position due at the far output, for the stream checks.
  // They are set at the start of the cycle, because the far check drops the
  // cycle's entry once it has compared the beat.
  dmg_lb_env  env;
  logic [2:0] far_quarters = '0;
  logic [4:0] far_beats    = '0;

  always @(posedge clk) far_quarters <= (env == null) ? 3'd0 : 3'(env.far.quarters_at(now()));
  always @(posedge clk) far_beats <= (env == null) ? 5'd0 : 5'(env.far.beats_at(now()));

  initial begin
    #1;
    tx_ctl.rst_n  <= 1'b0;
    far_ctl.rst_n <= 1'b0;
  end

  dmg_ctl_if                      tx_ctl       (clk);
  dmg_ctl_if                      far_ctl      (clk);
  dmg_apb_if                      tx_apb_if    (clk);
  dmg_apb_if                      far_apb_if   (clk);
  dmg_info_if  #(INFO_LANES)      info_if      (clk);
  dmg_coded_if #(LANES)           coded_if     (clk);
  dmg_line_if  #(LANES)           tx_line_if   (clk);
  dmg_out_if   #(HARD_LANES)      tx_hard_if   (clk);
  dmg_out_if   #(SOFT_WIDTH)      tx_soft_if   (clk);
  dmg_line_if  #(LANES)           far_line_if  (clk);
  dmg_out_if   #(SOFT_WIDTH)      far_soft_if  (clk);
  dmg_out_if   #(HARD_LANES)      far_hard_if  (clk);
  dmg_info_if  #(INFO_LANES)      far_info_if  (clk);
  dmg_coded_if #(LANES)           far_coded_if (clk);

  // ---------------------------------------------------------------------------
  // Transmitter
  // ---------------------------------------------------------------------------
  dmg_codec_top u_tx (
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
  // Far decoders
  // ---------------------------------------------------------------------------
  logic                 far_a_rst_n;
  logic                 far_b_rst_n;
  logic                 far_a_line_tvalid;
  logic                 far_b_line_tvalid;
  logic                 far_a_psel;
  logic                 far_b_psel;
  logic                 far_a_irq;
  logic                 far_b_irq;
  logic [31:0]          far_a_prdata;
  logic [31:0]          far_b_prdata;
  logic                 far_a_pready;
  logic                 far_b_pready;
  logic                 far_a_pslverr;
  logic                 far_b_pslverr;

  assign far_a_rst_n       = far_a ? far_ctl.rst_n : 1'b0;
  assign far_b_rst_n       = far_a ? 1'b0 : far_ctl.rst_n;
  assign far_a_line_tvalid = far_a && far_line_if.tvalid;
  assign far_b_line_tvalid = !far_a && far_line_if.tvalid;
  assign far_a_psel        = far_a && far_apb_if.psel;
  assign far_b_psel        = !far_a && far_apb_if.psel;

  assign far_ctl.irq        = far_a ? far_a_irq : far_b_irq;
  assign far_apb_if.prdata  = far_a ? far_a_prdata : far_b_prdata;
  assign far_apb_if.pready  = far_a ? far_a_pready : far_b_pready;
  assign far_apb_if.pslverr = far_a ? far_a_pslverr : far_b_pslverr;

  dmg_codec_top u_far_a (
    .clk           (clk),
    .rst_n         (far_a_rst_n),
    .s_line_tvalid (far_a_line_tvalid),
    .s_line_tdata  (far_line_if.tdata),
    .s_line_tuser  (far_line_if.tuser),
    .s_line_tlast  (far_line_if.tlast),
    .apb_psel      (far_a_psel),
    .apb_penable   (far_apb_if.penable),
    .apb_pwrite    (far_apb_if.pwrite),
    .apb_paddr     (far_apb_if.paddr),
    .apb_pwdata    (far_apb_if.pwdata),
    .apb_pstrb     (far_apb_if.pstrb),
    .apb_pprot     (far_apb_if.pprot),
    .apb_prdata    (far_a_prdata),
    .apb_pready    (far_a_pready),
    .apb_pslverr   (far_a_pslverr),
    .irq           (far_a_irq),
    .m_hard_tvalid (far_hard_if.tvalid),
    .m_hard_tdata  (far_hard_if.tdata),
    .m_hard_tuser  (far_hard_if.tuser),
    .m_hard_tlast  (far_hard_if.tlast),
    .s_info_tvalid (far_info_if.tvalid),
    .s_info_tready (far_info_if.tready),
    .s_info_tdata  (far_info_if.tdata),
    .s_info_tlast  (far_info_if.tlast),
    .m_coded_tvalid(far_coded_if.tvalid),
    .m_coded_tdata (far_coded_if.tdata),
    .m_coded_tuser (far_coded_if.tuser),
    .m_coded_tlast (far_coded_if.tlast)
  );

  dmg_rx_top u_far_b (
    .clk           (clk),
    .rst_n         (far_b_rst_n),
    .s_line_tvalid (far_b_line_tvalid),
    .s_line_tdata  (far_line_if.tdata),
    .s_line_tuser  (far_line_if.tuser),
    .s_line_tlast  (far_line_if.tlast),
    .apb_psel      (far_b_psel),
    .apb_penable   (far_apb_if.penable),
    .apb_pwrite    (far_apb_if.pwrite),
    .apb_paddr     (far_apb_if.paddr),
    .apb_pwdata    (far_apb_if.pwdata),
    .apb_pstrb     (far_apb_if.pstrb),
    .apb_pprot     (far_apb_if.pprot),
    .apb_prdata    (far_b_prdata),
    .apb_pready    (far_b_pready),
    .apb_pslverr   (far_b_pslverr),
    .irq           (far_b_irq),
    .m_soft_tvalid (far_soft_if.tvalid),
    .m_soft_tdata  (far_soft_if.tdata),
    .m_soft_tuser  (far_soft_if.tuser),
    .m_soft_tlast  (far_soft_if.tlast)
  );

  // ---------------------------------------------------------------------------
  // Output protocol of the far decoders
  // ---------------------------------------------------------------------------
  dmg_tb_stream_check #(
    .BEATS      (INFO_BEATS),
    .TAIL_BEATS (INFO_BEATS)
  ) u_stream_check_a (
    .clk      (clk),
    .rst_n    (far_a_rst_n),
    .tvalid   (far_hard_if.tvalid),
    .tuser    (far_hard_if.tuser),
    .tlast    (far_hard_if.tlast),
    .irq      (far_a_irq),
    .quarters (far_quarters),
    .beats    (5'd0)
  );

  dmg_tb_stream_check #(
    .BEATS      (BEATS),
    .TAIL_BEATS (BEATS / 2)
  ) u_stream_check_b (
    .clk      (clk),
    .rst_n    (far_b_rst_n),
    .tvalid   (far_soft_if.tvalid),
    .tuser    (far_soft_if.tuser),
    .tlast    (far_soft_if.tlast),
    .irq      (far_b_irq),
    .quarters (far_quarters),
    .beats    (far_beats)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    dmg_lb_test test;
    string      name;
    int         failed;

    if (!$value$plusargs("TEST=%s", name)) name = "lb_pauses";
    dmg_tb_log::test_name  = name;
    dmg_tb_log::fail_limit = dmg_tb_test::plusarg("MAX_FAILS", 1);

    env  = new(far_a, tx_ctl, far_ctl, tx_apb_if, far_apb_if, info_if, coded_if, tx_line_if, tx_soft_if,
               tx_hard_if, far_line_if, far_soft_if, far_hard_if, far_info_if, far_coded_if);
    env.monitor.parity = u_parity_if;
    test = make_lb_test(name, env);
    $display("test %s, seed %0d, M = %0d, far decoder variant %s", name, $get_initial_random_seed(), M,
             far_a ? "A" : "B");

    if (test == null) begin
      dmg_tb_log::fail($sformatf("no loopback test named %s", name));
    end else if (env.stimulus.load_plusarg()) begin
      env.configure_line();
      env.start();
      test.run();
    end

    failed = dmg_tb_log::failed + u_stream_check_a.failures + u_stream_check_b.failures;
    $display("%0d passed, %0d failed", dmg_tb_log::passed, failed);
    $finish;
  end

  // The transmitter's own line input and the far information input stay idle
  initial begin
    tx_line_if.tvalid  = 1'b0;
    tx_line_if.tdata   = '0;
    tx_line_if.tuser   = '0;
    tx_line_if.tlast   = 1'b0;
    far_info_if.tvalid = 1'b0;
    far_info_if.tdata  = '0;
    far_info_if.tlast  = 1'b0;
  end

  // The transmitter is variant A and has no soft output
  assign tx_soft_if.tvalid = 1'b0;
  assign tx_soft_if.tdata  = '0;
  assign tx_soft_if.tuser  = '0;
  assign tx_soft_if.tlast  = 1'b0;

endmodule
