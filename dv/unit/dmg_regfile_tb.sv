// =============================================================================
// dmg_regfile_tb.sv : directed register file testbench, both variants
// =============================================================================

// Deposit of one counter: low part, high part and its successor, no held
// carry and no saturation
`define DMG_PRESET(DUT, K, VALUE) \
  begin \
    DUT.u_events.g_counter[K].low_q       = VALUE[11:0]; \
    DUT.u_events.g_counter[K].high_q      = VALUE[31:12]; \
    DUT.u_events.g_counter[K].high_next_q = VALUE[31:12] + 20'd1; \
    DUT.u_events.g_counter[K].carry_q     = 1'b0; \
    DUT.u_events.g_counter[K].full_q      = 1'b0; \
  end

module dmg_regfile_tb;
  import dmg_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map (Deming-LDPC Interface, section 3)
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // verilog_format: off
  localparam addr_t ID             = 12'h000;
  localparam addr_t PARAM          = 12'h004;
  localparam addr_t CTRL           = 12'h008;
  localparam addr_t COMMAND        = 12'h00C;
  localparam addr_t STATUS         = 12'h010;
  localparam addr_t IRQ_STATUS     = 12'h014;
  localparam addr_t IRQ_ENABLE     = 12'h018;
  localparam addr_t VERSION        = 12'h01C;
  localparam addr_t CFG_W          = 12'h020;
  localparam addr_t CFG_I          = 12'h024;
  localparam addr_t CFG_P          = 12'h028;
  localparam addr_t CFG_L          = 12'h02C;
  localparam addr_t CFG_T          = 12'h030;
  localparam addr_t CFG_J          = 12'h034;
  localparam addr_t CFG_Z          = 12'h038;
  localparam addr_t CFG_ES         = 12'h03C;
  localparam addr_t DEC_ACTIVE     = 12'h040;
  localparam addr_t DEC_ACTIVE_L   = 12'h044;
  localparam addr_t ENC_ACTIVE     = 12'h048;
  localparam addr_t ENC_ACTIVE_L   = 12'h04C;
  localparam addr_t CAPABILITY     = 12'h050;
  localparam addr_t CFG_PM         = 12'h054;
  localparam addr_t DEC_ACTIVE_PM  = 12'h058;
  localparam addr_t ENC_ACTIVE_PM  = 12'h05C;
  localparam addr_t CNT_POSITIONS  = 12'h080;
  localparam addr_t CNT_CORRECTED  = 12'h084;
  localparam addr_t CNT_UNSAT      = 12'h088;
  localparam addr_t CNT_CADENCE    = 12'h08C;
  localparam addr_t CNT_RECON_DROP = 12'h090;
  localparam addr_t CNT_UNSAT_POS  = 12'h094;
  localparam addr_t CNT_ENC_LATE   = 12'h098;
  localparam addr_t CNT_ENC_LAST   = 12'h09C;
  localparam addr_t CNT_SKIP       = 12'h0A0;
  localparam addr_t TABLE          = 12'h100;

  localparam word_t ID_VALUE   = 32'h444D_4701;
  localparam word_t RELEASE    = 32'h0000_0107;
  localparam word_t CODES_NONE = 32'h0000_00FF;

  localparam int unsigned IRQ_CADENCE  = 1;
  localparam int unsigned IRQ_RECON    = 2;
  localparam int unsigned IRQ_UNSAT    = 3;
  localparam int unsigned IRQ_ENC_ERR  = 4;
  localparam int unsigned IRQ_DEC_TAKE = 5;

  localparam int unsigned PERIOD = 10;

  // Circulant sizes Q M/4, and the field width of CFG_Z
  localparam int Z1     = M / 4;
  localparam int Z2     = M / 2;
  localparam int Z3     = 3 * M / 4;
  localparam int Z4     = M;
  localparam int Z_BITS = $clog2(M) + 1;
  localparam int ACTIVE_Z = 16;

  // Largest window and the W[4] bit of DEC_ACTIVE and ENC_ACTIVE
  localparam int W_LARGEST = 8 * R;
  localparam int ACTIVE_W4 = 11;
  localparam int ACTIVE_ES = 15;

  // Counters from CNT_POSITIONS to CNT_SKIP, and the index of CNT_SKIP
  localparam int COUNTER_COUNT = 9;
  localparam int SKIP_INDEX    = 8;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  // Both variants are built side by side. The bus and the status inputs go to
  // the variant under test, and the other one sees an idle bus and no events.
  logic        clk;
  logic        rst_n;
  bit          variant;
  apb_req_t    apb_req;
  apb_rsp_t    apb_rsp;
  dec_ctrl_t   dec_ctrl;
  dec_status_t dec_status;
  enc_ctrl_t   enc_ctrl;
  enc_status_t enc_status;
  exit_stats_t exit_stats;
  logic        irq;

  apb_req_t    apb_req_a;
  apb_req_t    apb_req_b;
  apb_rsp_t    apb_rsp_a;
  apb_rsp_t    apb_rsp_b;
  dec_ctrl_t   dec_ctrl_a;
  dec_ctrl_t   dec_ctrl_b;
  dec_status_t dec_status_a;
  dec_status_t dec_status_b;
  enc_ctrl_t   enc_ctrl_a;
  enc_ctrl_t   enc_ctrl_b;
  enc_status_t enc_status_a;
  exit_stats_t exit_stats_a;
  exit_stats_t exit_stats_b;
  logic        irq_a;
  logic        irq_b;

  int unsigned passed;
  int unsigned failed;

  always_comb begin
    apb_req_a         = apb_req;
    apb_req_b         = apb_req;
    apb_req_a.psel    = apb_req.psel && variant;
    apb_req_a.penable = apb_req.penable && variant;
    apb_req_b.psel    = apb_req.psel && !variant;
    apb_req_b.penable = apb_req.penable && !variant;

    dec_status_a      = dec_status;
    dec_status_b      = dec_status;
    enc_status_a      = enc_status;
    exit_stats_a      = exit_stats;
    exit_stats_b      = exit_stats;
    if (variant) begin
      dec_status_b         = '0;
      dec_status_b.applied = CFG_RESET;
      exit_stats_b         = '0;
    end else begin
      dec_status_a         = '0;
      dec_status_a.applied = CFG_RESET;
      enc_status_a         = '0;
      exit_stats_a         = '0;
    end

    apb_rsp  = variant ? apb_rsp_a : apb_rsp_b;
    dec_ctrl = variant ? dec_ctrl_a : dec_ctrl_b;
    enc_ctrl = variant ? enc_ctrl_a : enc_ctrl_b;
    irq      = variant ? irq_a : irq_b;
  end

  dmg_regfile #(
      .VARIANT_A(1'b1)
  ) dut_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req_a),
      .apb_rsp   (apb_rsp_a),
      .dec_ctrl  (dec_ctrl_a),
      .dec_status(dec_status_a),
      .enc_ctrl  (enc_ctrl_a),
      .enc_status(enc_status_a),
      .exit_stats(exit_stats_a),
      .irq       (irq_a)
  );

  // Variant B encoder status is tied off, as in the variant B top
  dmg_regfile #(
      .VARIANT_A(1'b0)
  ) dut_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req_b),
      .apb_rsp   (apb_rsp_b),
      .dec_ctrl  (dec_ctrl_b),
      .dec_status(dec_status_b),
      .enc_ctrl  (enc_ctrl_b),
      .enc_status('0),
      .exit_stats(exit_stats_b),
      .irq       (irq_b)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Checks and expected values
  // ---------------------------------------------------------------------------
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("variant %s: %s", variant ? "A" : "B", what);
    end
  endfunction

  function automatic void expect_equal(input string what, input word_t actual,
                                       input word_t expected);
    check(actual === expected, $sformatf("%s: read %h, expected %h", what, actual, expected));
  endfunction

  // Field of width bits after a write of data with the byte strobes given
  function automatic word_t strobed(input word_t current, input word_t data,
                                    input logic [3:0] strobe, input int width);
    word_t result;
    for (int n = 0; n < 4; n++) begin
      result[n*8+:8] = strobe[n] ? data[n*8+:8] : current[n*8+:8];
    end
    return result & ((word_t'(1) << width) - 1);
  endfunction

  // PARAM keeps a 4-bit W_MAX field, which reads W_MAX mod 16
  function automatic word_t param_value();
    return word_t'(M) | (word_t'(5) << 16) | (word_t'(W_LARGEST % 16) << 20) |
        (word_t'(variant) << 24);
  endfunction

  function automatic word_t capability_value();
    return word_t'(R) | (word_t'(W_LARGEST) << 8) | (word_t'(M) << 16);
  endfunction

  // First failed rule of the refused-set table (Codec Specification, 9.2).
  // A pass takes N = ceil(W / R) issue steps and passes are S = max(N, D)
  // cycles apart.
  function automatic int unsigned expected_code(input int w, input int i, input int p, input int l,
                                                input int t, input int j, input int z,
                                                input table_t shifts, input word_t masks = '0);
    int n;
    int s;
    int q;
    int sent;
    int most;
    bit none;
    n = (w + R - 1) / R;
    s = (n > 5) ? n : 5;
    if (w < 4 || w > W_LARGEST) return 1;
    if (i < 1 || i > 8) return 2;
    if (p < 8 || p > 255) return 3;
    if (l < 16 || l > 512) return 4;
    if (t < 1 || t > 4) return 5;
    if ((i - 1) * s + n > p) return 6;
    if ((i - 1) * s + 5 > p - 1) return 7;
    if (j < 3 || j > 4) return 8;
    if (!(z inside {Z1, Z2, Z3, Z4})) return 9;
    for (int e = 0; e < t; e++) begin
      for (int r = 0; r < j; r++) begin
        for (int c = 0; c < 2; c++) begin
          if (int'(shifts[e][r][c]) >= z) return 10;
        end
      end
    end

    // Parity beats sent by each phase, n below 2Q with mask bit n clear
    q    = 4 * z / M;
    most = 0;
    none = 1'b0;
    for (int phase = 0; phase < 4; phase++) begin
      sent = 0;
      for (int beat = 0; beat < 2 * q; beat++) begin
        if (!masks[8*phase+beat]) sent++;
      end
      if (sent > most) most = sent;
      if (sent == 0) none = 1'b1;
    end
    if (p < 3 * q || p < 2 * q + most) return 11;
    if (none) return 12;
    return 0;
  endfunction

  // Counters are preset through the hierarchy, because counting up to these
  // values would take too long. The counter assertions of the clock around
  // the deposit are killed, since the jump is no step of the counter.
  task automatic preset_counter(input int unsigned index, input word_t value);
    logic [4:0] target;
    target = {variant, 4'(index)};
    @(negedge clk);
    $assertkill(0, dut_a.u_events);
    $assertkill(0, dut_b.u_events);
    case (target)
      5'b1_0000: `DMG_PRESET(dut_a, 0, value)
      5'b1_0001: `DMG_PRESET(dut_a, 1, value)
      5'b1_1000: `DMG_PRESET(dut_a, 8, value)
      5'b0_0000: `DMG_PRESET(dut_b, 0, value)
      5'b0_0001: `DMG_PRESET(dut_b, 1, value)
      5'b0_1000: `DMG_PRESET(dut_b, 8, value)
      default:   $fatal(1, "no preset for counter %0d", index);
    endcase
    @(negedge clk);
    $asserton(0, dut_a.u_events);
    $asserton(0, dut_b.u_events);
  endtask

  // ---------------------------------------------------------------------------
  // Bus and event drivers, all driven at the falling edge
  // ---------------------------------------------------------------------------
  task automatic apb_setup(input bit write, input addr_t addr, input word_t data,
                           input logic [3:0] strobe);
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = data;
    apb_req.pstrb   = strobe;
    apb_req.pprot   = 3'b010;
  endtask

  task automatic apb_enable();
    @(negedge clk);
    apb_req.penable = 1'b1;
  endtask

  // Sample just before the completing edge, then release the bus and events
  task automatic apb_complete(output word_t data, output logic error);
    #(PERIOD / 2 - 1);
    check(apb_rsp.pready === 1'b1, "PREADY low");
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    clear_events();
  endtask

  task automatic write_reg(input addr_t addr, input word_t data, input logic [3:0] strobe = 4'hF,
                           input logic expect_error = 1'b0);
    word_t unused;
    logic  error;
    apb_setup(1'b1, addr, data, strobe);
    apb_enable();
    apb_complete(unused, error);
    check(error === expect_error, $sformatf("write %h: PSLVERR %b", addr, error));
  endtask

  task automatic read_reg(input addr_t addr, output word_t data, input logic expect_error = 1'b0);
    logic error;
    apb_setup(1'b0, addr, '0, 4'h0);
    apb_enable();
    apb_complete(data, error);
    check(error === expect_error, $sformatf("read %h: PSLVERR %b", addr, error));
  endtask

  task automatic check_reg(input addr_t addr, input word_t expected,
                           input logic expect_error = 1'b0);
    word_t data;
    read_reg(addr, data, expect_error);
    expect_equal($sformatf("register %h", addr), data, expected);
  endtask

  function automatic void clear_events();
    dec_status.take        = 1'b0;
    dec_status.frame_start = 1'b0;
    dec_status.cadence_err = 1'b0;
    dec_status.recon_drop  = 1'b0;
    dec_status.skipped     = '0;
    enc_status.take        = 1'b0;
    enc_status.frame_start = 1'b0;
    enc_status.late_beats  = '0;
    enc_status.last_err    = 1'b0;
    exit_stats             = '0;
  endfunction

  task automatic pulse_cycle();
    @(posedge clk);
    #1;
    clear_events();
  endtask

  function automatic void set_stats(input int unsigned unsat, input int unsigned corrected);
    exit_stats.valid      = 1'b1;
    exit_stats.unsat      = UNSAT_W'(unsat);
    exit_stats.unsat_flag = (unsat != 0);
    exit_stats.corrected  = CORR_W'(corrected);
  endfunction

  task automatic write_set(input int w, input int i, input int p, input int l, input int t,
                           input int j = 4, input int z = M);
    write_reg(CFG_W, word_t'(w));
    write_reg(CFG_I, word_t'(i));
    write_reg(CFG_P, word_t'(p));
    write_reg(CFG_L, word_t'(l));
    write_reg(CFG_T, word_t'(t));
    write_reg(CFG_J, word_t'(j));
    write_reg(CFG_Z, word_t'(z));
  endtask

  // Shadow table as written by this testbench, so only changed entries are
  // written again
  table_t shadow_table;

  task automatic write_table(input table_t shifts);
    for (int n = 0; n < 32; n++) begin
      if (shifts[n/8][(n/2)%4][n%2] !== shadow_table[n/8][(n/2)%4][n%2]) begin
        write_reg(TABLE + addr_t'(4 * n), word_t'(shifts[n/8][(n/2)%4][n%2]));
        shadow_table[n/8][(n/2)%4][n%2] = shifts[n/8][(n/2)%4][n%2];
      end
    end
  endtask

  // The shipped table folded below Z, with entry bad (n = 8e + 2j + c, or -1
  // for none) raised to Z or above. A Z off the quarters folds it below M/2.
  function automatic table_t table_below(input int z, input int bad);
    table_t shifts;
    int     size;
    size = (z inside {Z1, Z2, Z3, Z4}) ? z : Z2;
    for (int n = 0; n < 32; n++) begin
      shifts[n/8][(n/2)%4][n%2] = shift_t'(int'(SHIPPED_TABLE[n/8][(n/2)%4][n%2]) % size);
    end
    if (bad >= 0) begin
      if (size >= M) $fatal(1, "no shift at or above Z = M");
      shifts[bad/8][(bad/2)%4][bad%2] = shift_t'((bad % 2 == 0) ? size : M - 1);
    end
    return shifts;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic check_reset_values();
    check_reg(ID, ID_VALUE);
    check_reg(PARAM, param_value());
    check_reg(CTRL, variant ? 32'h3 : 32'h1);
    check_reg(COMMAND, 32'h0);
    check_reg(STATUS, CODES_NONE | (word_t'(dec_status.idle) << 10));
    check_reg(IRQ_STATUS, 32'h0);
    check_reg(IRQ_ENABLE, 32'h0);
    check_reg(VERSION, RELEASE);
    check_reg(CAPABILITY, capability_value());
    check_reg(CFG_W, 32'd8);
    check_reg(CFG_I, 32'd2);
    check_reg(CFG_P, 32'd16);
    check_reg(CFG_L, 32'd64);
    check_reg(CFG_T, 32'd3);
    check_reg(CFG_J, 32'd4);
    check_reg(CFG_Z, word_t'(M));
    check_reg(CFG_ES, 32'h0);
    check_reg(CFG_PM, 32'h0);
    check_reg(DEC_ACTIVE_PM, word_t'(dec_status.applied.pm));
    check_reg(ENC_ACTIVE_PM, variant ? word_t'(enc_status.applied.pm) : 32'h0);
    shadow_table = SHIPPED_TABLE;
    for (int k = 0; k < COUNTER_COUNT; k++) begin
      check_reg(CNT_POSITIONS + addr_t'(4 * k), 32'h0);
    end
    for (int n = 0; n < 32; n++) begin
      check_reg(TABLE + addr_t'(4 * n), word_t'(SHIPPED_TABLE[n/8][(n/2)%4][n%2]));
    end
    check(dec_ctrl.pending_valid === 1'b0 && enc_ctrl.pending_valid === 1'b0,
          "a set is pending after reset");
    check(dec_ctrl.enable === 1'b1 && dec_ctrl.sync_set === 1'b0 && enc_ctrl.enable === variant,
          "control outputs not at reset values");
    check(irq === 1'b0, "irq high after reset");
  endtask

  // Setup phase in the last reset cycle and access phase in the first cycle
  // after the release
  task automatic access_across_release(input bit write, input addr_t addr, input word_t wdata,
                                       input logic [3:0] strobe, output word_t data,
                                       output logic error);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    apb_setup(write, addr, wdata, strobe);
    apb_enable();
    rst_n = 1'b1;
    apb_complete(data, error);
  endtask

  // Setup phase in the first cycle after the release
  task automatic access_after_release(input bit write, input addr_t addr, input word_t wdata,
                                      output word_t data, output logic error);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = 4'hF;
    apb_enable();
    apb_complete(data, error);
  endtask

  // Setup registers of the variant under test, as a write to CTRL with every
  // strobe and an error
  function automatic void deposit_setup_registers();
    if (variant) begin
      dut_a.write_select_q                 = '0;
      dut_a.write_select_q[dut_a.SEL_CTRL] = 1'b1;
      dut_a.error_q                        = 1'b1;
      dut_a.strobe_q                       = '1;
    end else begin
      dut_b.write_select_q                 = '0;
      dut_b.write_select_q[dut_b.SEL_CTRL] = 1'b1;
      dut_b.error_q                        = 1'b1;
      dut_b.strobe_q                       = '1;
    end
  endfunction

  task automatic test_access_in_reset();
    word_t data;
    logic  error;

    // Setup and access both inside reset
    @(negedge clk);
    rst_n = 1'b0;
    apb_setup(1'b1, CFG_W, 32'd7, 4'hF);
    apb_enable();
    apb_complete(data, error);
    check(error === 1'b0, "PSLVERR on a write during reset");
    apb_setup(1'b0, ID, '0, 4'h0);
    apb_enable();
    apb_complete(data, error);
    expect_equal("read during reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on a read during reset");
    check(irq === 1'b0 && dec_ctrl.pending_valid === 1'b0, "irq or pending during reset");
    @(negedge clk);
    rst_n = 1'b1;

    // An access phase in the first cycle after the release whose setup phase
    // fell in reset has no effect and returns zero (Deming-LDPC Interface,
    // section 5)
    access_across_release(1'b1, CFG_W, 32'd5, 4'hF, data, error);
    expect_equal("write set up in reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on a write set up in reset");
    check_reg(CFG_W, 32'd8);

    access_across_release(1'b1, CFG_J, 32'd3, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a CFG_J write set up in reset");
    check_reg(CFG_J, 32'd4);

    access_across_release(1'b1, CFG_Z, word_t'(Z1), 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a CFG_Z write set up in reset");
    check_reg(CFG_Z, word_t'(M));

    access_across_release(1'b1, CFG_ES, 32'h1, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a CFG_ES write set up in reset");
    check_reg(CFG_ES, 32'h0);

    access_across_release(1'b1, CFG_PM, 32'hFFFF_FFFF, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a CFG_PM write set up in reset");
    check_reg(CFG_PM, 32'h0);

    access_across_release(1'b0, DEC_ACTIVE_PM, '0, 4'h0, data, error);
    expect_equal("DEC_ACTIVE_PM read set up in reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on a DEC_ACTIVE_PM read set up in reset");

    access_across_release(1'b0, CNT_SKIP, '0, 4'h0, data, error);
    expect_equal("CNT_SKIP read set up in reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on a CNT_SKIP read set up in reset");

    access_across_release(1'b0, PARAM, '0, 4'h0, data, error);
    expect_equal("read set up in reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on a read set up in reset");

    access_across_release(1'b1, CTRL, 32'h0, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a CTRL write set up in reset");
    check_reg(CTRL, variant ? 32'h3 : 32'h1);

    access_across_release(1'b1, COMMAND, 32'h3, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on an APPLY set up in reset");
    check(dec_ctrl.pending_valid === 1'b0 && enc_ctrl.pending_valid === 1'b0,
          "APPLY set up in reset left a set pending");
    check_reg(STATUS, CODES_NONE | (word_t'(dec_status.idle) << 10));
    check_reg(IRQ_STATUS, 32'h0);

    access_across_release(1'b1, 12'h0FC, 32'h1, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on an unlisted write set up in reset");
    access_across_release(1'b0, 12'h0FC, '0, 4'h0, data, error);
    check(error === 1'b0, "PSLVERR on an unlisted read set up in reset");
    access_across_release(1'b1, ID, 32'h1, 4'hF, data, error);
    check(error === 1'b0, "PSLVERR on a read-only write set up in reset");

    // The earliest access served has its setup phase in the first cycle
    // after the release
    access_after_release(1'b1, CFG_W, 32'd5, data, error);
    check(error === 1'b0, "first write after reset refused");
    check_reg(CFG_W, 32'd5);
    write_reg(CFG_W, 32'd8);

    access_after_release(1'b1, CFG_J, 32'd3, data, error);
    check(error === 1'b0, "first CFG_J write after reset refused");
    check_reg(CFG_J, 32'd3);
    write_reg(CFG_J, 32'd4);

    access_after_release(1'b1, CFG_Z, word_t'(Z2), data, error);
    check(error === 1'b0, "first CFG_Z write after reset refused");
    check_reg(CFG_Z, word_t'(Z2));
    write_reg(CFG_Z, word_t'(M));

    access_after_release(1'b1, CFG_ES, 32'h1, data, error);
    check(error === 1'b0, "first CFG_ES write after reset refused");
    check_reg(CFG_ES, 32'h1);
    write_reg(CFG_ES, 32'h0);

    // The masks written first after reset reach the very next APPLY
    access_after_release(1'b1, CFG_PM, 32'h00FF_0000, data, error);
    check(error === 1'b0, "first CFG_PM write after reset refused");
    write_reg(COMMAND, 32'h1);
    check_reg(STATUS, 32'hFC | (word_t'(dec_status.idle) << 10));
    check_reg(CFG_PM, 32'h00FF_0000);
    write_reg(CFG_PM, 32'h0);
    write_reg(IRQ_STATUS, 32'h3F);

    access_after_release(1'b0, CNT_SKIP, '0, data, error);
    expect_equal("first CNT_SKIP read after reset", data, 32'h0);
    check(error === 1'b0, "PSLVERR on the first CNT_SKIP read after reset");

    access_after_release(1'b0, PARAM, '0, data, error);
    expect_equal("first read after reset", data, param_value());
    check(error === 1'b0, "PSLVERR on the first read after reset");

    access_after_release(1'b0, 12'h0FC, '0, data, error);
    check(error === 1'b1, "first unlisted read after reset without PSLVERR");

    // Power-up values in the setup registers and a reset with no clock edge,
    // as when the clock is stopped during reset. The access cycle after it
    // must neither write CTRL nor raise PSLVERR.
    @(negedge clk);
    deposit_setup_registers();
    #1;
    rst_n = 1'b0;
    #1;
    rst_n = 1'b1;
    #(PERIOD / 2 - 3);
    check(apb_rsp.pslverr === 1'b0, "PSLVERR from power-up setup registers");
    expect_equal("read data from power-up setup registers", apb_rsp.prdata, 32'h0);
    check_reg(CTRL, variant ? 32'h3 : 32'h1);
  endtask

  typedef struct {
    int w;
    int i;
    int p;
    int l;
    int t;
    int j;
    int z;
    int bad;
  } set_t;

  task automatic test_apply_codes();
    set_t        sets     [ $];
    set_t        set;
    table_t      shifts;
    int unsigned code;
    cfg_t        previous;
    word_t       status;
    word_t       irq_bits;
    int          seen     [16];

    // One set for every code, and sets that fail several rules. A J out of
    // range in a set that an earlier rule refuses keeps that rule's code.
    // verilog_format: off
    sets = '{
      '{6, 2, 16, 64, 3, 4, Z4, -1},
      '{3, 2, 16, 64, 3, 4, Z4, -1},
      '{9, 0, 15, 15, 0, 4, Z4, -1},
      '{6, 0, 16, 64, 3, 4, Z4, -1},
      '{6, 9, 16, 64, 3, 4, Z4, -1},
      '{6, 2, 15, 64, 3, 4, Z4, -1},
      '{6, 2, 16, 15, 3, 4, Z4, -1},
      '{6, 2, 16, 513, 3, 4, Z4, -1},
      '{6, 2, 16, 64, 0, 4, Z4, -1},
      '{6, 2, 16, 64, 5, 4, Z4, -1},
      '{8, 8, 63, 64, 3, 4, Z4, -1},
      '{4, 4, 19, 64, 3, 4, Z4, -1},
      '{4, 4, 20, 64, 3, 4, Z4, -1},
      '{4, 4, 21, 64, 1, 4, Z4, -1},
      '{8, 8, 64, 512, 4, 4, Z4, -1},
      '{5, 3, 16, 16, 1, 4, Z4, -1},
      '{5, 3, 15, 16, 1, 4, Z4, -1},
      '{4, 1, 16, 16, 2, 4, Z4, -1},
      '{6, 2, 16, 64, 3, 3, Z4, -1},
      '{6, 2, 16, 64, 3, 0, Z4, -1},
      '{6, 2, 16, 64, 3, 2, Z4, -1},
      '{6, 2, 16, 64, 3, 5, Z4, -1},
      '{8, 8, 64, 512, 4, 7, Z4, -1},
      '{3, 2, 16, 64, 3, 0, Z4, -1},
      '{6, 2, 16, 64, 0, 5, Z4, -1},
      '{4, 4, 19, 64, 3, 2, Z4, -1},
      '{8, 8, 63, 64, 3, 6, Z4, -1},
      '{4, 1, 16, 16, 2, 3, Z4, -1},
      '{5, 3, 16, 16, 1, 3, Z4, -1},

      // The largest window, N = S = 8 in both builds
      '{W_LARGEST, 8, 63, 64, 3, 4, Z4, -1},
      '{W_LARGEST, 8, 64, 64, 3, 4, Z4, -1},
      '{W_LARGEST + 1, 8, 64, 64, 3, 4, Z4, -1},

      // P from 8, and the line beats of Z against P
      '{4, 1, 8, 16, 1, 4, Z1, -1},
      '{4, 1, 8, 16, 2, 4, Z2, -1},
      '{4, 1, 8, 16, 3, 3, Z2, -1},
      '{4, 1, 8, 16, 3, 4, Z3, -1},
      '{4, 1, 8, 16, 3, 4, Z4, -1},
      '{4, 1, 11, 16, 3, 3, Z3, -1},
      '{4, 1, 12, 16, 3, 3, Z3, -1},
      '{4, 1, 15, 16, 3, 4, Z4, -1},
      '{4, 1, 7, 16, 1, 4, Z1, -1},
      '{4, 1, 12, 64, 1, 4, Z3, -1},
      '{8, 8, 255, 512, 4, 4, Z3, -1},
      '{5, 3, 16, 16, 1, 4, Z2, -1},
      '{6, 2, 16, 64, 3, 4, Z1, -1},

      // Z off the quarters
      '{6, 2, 16, 64, 3, 4, 0, -1},
      '{6, 2, 16, 64, 3, 4, Z1 - 1, -1},
      '{6, 2, 16, 64, 3, 4, Z1 + 1, -1},
      '{6, 2, 16, 64, 3, 4, Z2 + 1, -1},
      '{6, 2, 16, 64, 3, 4, M + Z1, -1},
      '{6, 2, 16, 64, 3, 4, 2 * M - 1, -1},

      // Shifts in use at or above Z, and entries out of use left there
      '{6, 2, 16, 64, 3, 4, Z2, 0},
      '{6, 2, 16, 64, 3, 4, Z2, 23},
      '{6, 2, 16, 64, 2, 4, Z2, 23},
      '{6, 2, 16, 64, 3, 3, Z2, 14},
      '{6, 2, 16, 64, 3, 3, Z2, 13},
      '{6, 2, 16, 64, 4, 4, Z1, 27},
      '{6, 2, 16, 64, 3, 4, Z1, 27},
      '{6, 2, 16, 64, 1, 3, Z3, 31},
      '{6, 2, 16, 64, 1, 3, Z3, 5},
      '{6, 2, 16, 64, 1, 4, Z3, 8},
      '{4, 1, 8, 16, 1, 3, Z1, 30},

      // Several rules fail, the first is reported
      '{6, 2, 16, 64, 3, 5, 0, -1},
      '{6, 2, 7, 64, 3, 4, Z1 + 1, -1},
      '{6, 2, 16, 64, 0, 4, 0, -1},
      '{6, 2, 16, 64, 3, 4, Z2 + 1, 0},
      '{4, 1, 8, 16, 3, 4, Z3, 0},
      '{4, 1, 8, 16, 3, 4, Z1 + 1, -1},
      '{4, 1, 8, 16, 3, 5, Z3, 0},
      '{6, 2, 8, 64, 3, 4, Z3, -1},
      '{4, 4, 19, 64, 3, 4, Z1 + 1, 0},
      '{4, 1, 7, 16, 3, 4, Z3, 0},

      // Accepted last, so both codes read OK below
      '{6, 2, 16, 64, 3, 4, Z4, -1}
    };
    // verilog_format: on
    foreach (seen[k]) seen[k] = 0;

    foreach (sets[n]) begin
      set = sets[n];
      shifts = table_below(set.z, set.bad);
      code = expected_code(set.w, set.i, set.p, set.l, set.t, set.j, set.z & ((1 << Z_BITS) - 1),
                           shifts);
      seen[code]++;

      // The last shadow write completes just before the APPLY. ES has no
      // rule, so it alternates and never changes the code.
      write_reg(IRQ_STATUS, 32'h3F);
      write_reg(CFG_ES, word_t'(n % 2));
      write_table(shifts);
      write_set(set.w, set.i, set.p, set.l, set.t, set.j, set.z);
      previous = dec_ctrl.pending;

      write_reg(COMMAND, 32'h3);
      read_reg(STATUS, status);
      expect_equal($sformatf("set %0d decoder code", n), status & 32'hF, word_t'(code));
      expect_equal($sformatf("set %0d encoder code", n), (status >> 4) & 32'hF,
                   variant ? word_t'(code) : 32'hF);
      read_reg(IRQ_STATUS, irq_bits);
      expect_equal($sformatf("set %0d refused bit", n), irq_bits & 32'h1, word_t'(code != 0));

      if (code == 0) begin
        check(
            dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.w === W_W'(set.w) &&
              dec_ctrl.pending.i === I_W'(set.i) && dec_ctrl.pending.p === P_W'(set.p) &&
              dec_ctrl.pending.l === L_W'(set.l) && dec_ctrl.pending.t === T_W'(set.t) &&
              dec_ctrl.pending.j === J_W'(set.j) && dec_ctrl.pending.z === Z_W'(set.z) &&
              dec_ctrl.pending.es === 1'(n % 2) && dec_ctrl.pending.shifts === shifts,
            $sformatf("set %0d accepted but not pending", n));
        expect_equal("pending bits", (status >> 8) & 32'h3, variant ? 32'h3 : 32'h1);
        check(
            !variant || (enc_ctrl.pending_valid === 1'b1 && enc_ctrl.pending === dec_ctrl.pending),
            $sformatf("set %0d not pending for the encoder", n));
      end else begin
        check(dec_ctrl.pending === previous, $sformatf("refused set %0d changed the pending set", n
              ));
      end
      check(variant || enc_ctrl.pending_valid === 1'b0, "variant B encoder set pending");
    end

    // The list reaches every code
    for (int k = 0; k <= 11; k++) begin
      check(seen[k] > 0, $sformatf("no set gave code %0d", k));
    end
    write_table(SHIPPED_TABLE);
    write_reg(CFG_Z, word_t'(M));

    // ES alone differs between two APPLYs, and each side keeps the ES of its
    // own APPLY
    write_reg(CFG_ES, 32'h1);
    write_reg(COMMAND, 32'h3);
    check(dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.es === 1'b1,
          "APPLY_DEC did not capture ES = 1");
    check(!variant || (enc_ctrl.pending_valid === 1'b1 && enc_ctrl.pending.es === 1'b1),
          "APPLY_ENC did not capture ES = 1");
    write_reg(CFG_ES, 32'h0);
    check(dec_ctrl.pending.es === 1'b1, "shadow ES write changed the pending set");
    write_reg(COMMAND, 32'h1);
    check(dec_ctrl.pending.es === 1'b0, "APPLY_DEC did not capture ES = 0");
    check(!variant || enc_ctrl.pending.es === 1'b1, "APPLY_DEC changed the encoder ES");
    write_reg(COMMAND, 32'h2);
    check(!variant || enc_ctrl.pending.es === 1'b0, "APPLY_ENC did not capture ES = 0");
    read_reg(STATUS, status);
    expect_equal("codes after ES alone changed", status & 32'hFF, variant ? 32'h00 : 32'hF0);

    // Refused while a set is pending leaves it pending
    write_set(6, 2, 16, 64, 3);
    write_reg(COMMAND, 32'h1);
    write_reg(CFG_W, 32'd17);
    write_reg(COMMAND, 32'h1);
    check(dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.w === W_W'(6),
          "refused APPLY disturbed the pending set");
    check_reg(STATUS,
              32'h1 | (variant ? 32'h00 : 32'hF0) | (32'h1 << 8) |
              (word_t'(variant) << 9) | (word_t'(dec_status.idle) << 10));
    write_reg(CFG_W, 32'd8);

    // A table write reaches the pending set only through APPLY
    write_reg(TABLE + 12'h2C, 32'h3);
    check(dec_ctrl.pending.shifts[1][1][1] === SHIPPED_TABLE[1][1][1],
          "shadow table write changed the pending set");
    write_reg(COMMAND, 32'h1);
    check(dec_ctrl.pending.shifts[1][1][1] === shift_t'(3), "applied table entry 11 missing");
    write_reg(TABLE + 12'h2C, word_t'(SHIPPED_TABLE[1][1][1]));
  endtask

  // Random sets against the reference, with random tables whose entries in
  // use may reach Z
  task automatic test_apply_random(input int count);
    table_t      shifts;
    int          w;
    int          i;
    int          p;
    int          l;
    int          t;
    int          j;
    int          z;
    int          size;
    int unsigned code;
    word_t       status;
    int          seen       [16];
    int unsigned z_kind;
    string       name;
    bit          es;
    word_t       masks;
    int          masks_seed;
    word_t       draw;
    word_t       bits;

    foreach (seen[k]) seen[k] = 0;
    masks_seed = 5;
    for (int n = 0; n < count; n++) begin
      w = $urandom_range(3, W_LARGEST + 1);
      i = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 9) : $urandom_range(1, 2);
      p = ($urandom_range(0, 7) == 0) ? 255 : $urandom_range(6, 40);
      l = ($urandom_range(0, 7) == 0) ? 513 : $urandom_range(16, 80);
      t = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 7) : $urandom_range(1, 4);
      j = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 7) : $urandom_range(3, 4);
      z_kind = $urandom_range(0, 4);
      case (z_kind)
        0:       z = $urandom_range(0, 2 * M - 1);
        default: z = $urandom_range(1, 4) * M / 4;
      endcase
      size = (z > 0 && z <= M) ? z : M;
      for (int e = 0; e < T_MAX; e++) begin
        for (int r = 0; r < DL; r++) begin
          for (int c = 0; c < COLS; c++) begin
            shifts[e][r][c] = shift_t'(($urandom_range(0, 15) == 0) ? $urandom_range(0, M - 1) :
                                       $urandom_range(0, size - 1));
          end
        end
      end
      // Half of the sets puncture, a phase at a time: none, all, or random.
      // The masks come from a seed of their own, so the other fields are
      // drawn as before puncturing and still reach every older code.
      masks = '0;
      draw  = word_t'($random(masks_seed));
      bits  = word_t'($random(masks_seed));
      if (draw[31]) begin
        for (int phase = 0; phase < 4; phase++) begin
          case (draw[3*phase+:3])
            3'd0:       masks[8*phase+:8] = 8'hFF;
            3'd1, 3'd2: masks[8*phase+:8] = 8'h00;
            default:    masks[8*phase+:8] = bits[8*phase+:8];
          endcase
        end
      end
      code = expected_code(w, i, p, l, t, j, z, shifts, masks);
      seen[code]++;
      es = 1'($urandom_range(0, 1));

      write_table(shifts);
      write_reg(CFG_ES, word_t'(es));
      write_reg(CFG_PM, masks);
      write_set(w, i, p, l, t, j, z);
      write_reg(COMMAND, 32'h1);
      read_reg(STATUS, status);
      name = $sformatf("random set %0d (W %0d I %0d P %0d L %0d T %0d J %0d Z %0d", n, w, i, p, l,
                       t, j, z);
      name = $sformatf("%s PM %h) code", name, masks);
      expect_equal(name, status & 32'hF, word_t'(code));
      if (code == 0) begin
        check(dec_ctrl.pending.es === es, $sformatf("random set %0d pending ES", n));
        check(dec_ctrl.pending.pm === punct_set_t'(masks), {name, " pending masks"});
      end
    end
    write_reg(CFG_ES, 32'h0);
    write_reg(CFG_PM, 32'h0);
    for (int k = 0; k <= 12; k++) begin
      check(seen[k] > 0, $sformatf("no random set gave code %0d", k));
    end
    write_table(SHIPPED_TABLE);
    write_set(8, 2, 16, 64, 3);
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  // Every boundary of the range and fit rules, with the code worked out by
  // hand for each build. Sets at P below 16 use Z = M/4 so that the beat fit
  // passes. The reference function must agree with each hand code.
  typedef struct {
    int w;
    int i;
    int p;
    int code;
  } boundary_t;

  task automatic test_fit_boundaries();
    boundary_t   cases     [$];
    boundary_t   item;
    int          z;
    int unsigned reference;
    word_t       status;
    string       name;

    // verilog_format: off
    if (R == 2) begin
      cases = '{
        '{16, 2, 16, 0},  // N = S = 8
        '{16, 2, 15, 6},
        '{17, 2, 16, 1},
        '{31, 2, 16, 1},
        '{0, 2, 16, 1},
        '{3, 1, 8, 1},
        '{4, 1, 8, 0},  // N = 2, S = D
        '{4, 1, 7, 3},
        '{16, 1, 8, 0},
        '{17, 1, 8, 1},
        '{9, 1, 8, 0},
        '{16, 8, 64, 0},
        '{16, 8, 63, 6},
        '{16, 9, 255, 2},
        '{10, 2, 11, 0},  // N = S = D, write-back bound
        '{10, 2, 10, 7},
        '{11, 2, 12, 0},  // N = S = 6, both rules bound
        '{11, 2, 11, 6},
        '{4, 8, 41, 0},  // N = 2, S = D
        '{4, 8, 40, 7},
        '{13, 4, 28, 0},  // N = S = 7
        '{13, 4, 27, 6},
        '{9, 3, 16, 0},  // N = S = D
        '{9, 3, 15, 7},
        '{12, 8, 48, 0},  // N = S = 6
        '{12, 8, 47, 6},
        '{15, 3, 24, 0},  // N = S = 8
        '{15, 3, 23, 6}
      };
    end else begin
      cases = '{
        '{8, 2, 16, 0},  // N = S = 8
        '{8, 2, 15, 6},
        '{9, 1, 8, 1},
        '{9, 2, 16, 1},
        '{16, 2, 16, 1},
        '{17, 2, 16, 1},
        '{31, 2, 16, 1},
        '{0, 2, 16, 1},
        '{3, 1, 8, 1},
        '{4, 1, 8, 0},
        '{4, 1, 7, 3},
        '{8, 1, 8, 0},
        '{8, 8, 64, 0},
        '{8, 8, 63, 6},
        '{8, 9, 255, 2},
        '{5, 2, 11, 0},  // N = S = D, write-back bound
        '{5, 2, 10, 7},
        '{6, 2, 12, 0},  // N = S = 6, both rules bound
        '{6, 2, 11, 6},
        '{4, 8, 41, 0},  // N = 4, S = D
        '{4, 8, 40, 7},
        '{7, 4, 28, 0},  // N = S = 7
        '{7, 4, 27, 6}
      };
    end
    // verilog_format: on

    write_table(SHIPPED_TABLE);
    foreach (cases[n]) begin
      item = cases[n];
      z = (item.p < 16) ? Z1 : Z4;
      write_table(table_below(z, -1));
      reference = expected_code(item.w, item.i, item.p, 64, 3, 4, z, shadow_table);
      name = $sformatf("R = %0d, W %0d I %0d P %0d", R, item.w, item.i, item.p);
      check(reference == item.code, $sformatf(
            "%s: reference code %0d, hand code %0d", name, reference, item.code));

      write_reg(IRQ_STATUS, 32'h3F);
      write_set(item.w, item.i, item.p, 64, 3, 4, z);
      write_reg(COMMAND, 32'h3);
      read_reg(STATUS, status);
      expect_equal({name, " decoder code"}, status & 32'hF, word_t'(item.code));
      expect_equal({name, " encoder code"}, (status >> 4) & 32'hF,
                   variant ? word_t'(item.code) : 32'hF);
      if (item.code == 0) begin
        check(
            dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.w === W_W'(item.w) &&
                  dec_ctrl.pending.i === I_W'(item.i) && dec_ctrl.pending.p === P_W'(item.p),
            $sformatf("W %0d I %0d P %0d accepted but not pending", item.w, item.i, item.p));
      end
    end

    // An accepted set last, so both codes read OK below
    write_table(SHIPPED_TABLE);
    write_set(8, 2, 16, 64, 3);
    write_reg(COMMAND, 32'h3);
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  // Boundaries of the beat rules for each Z, with the code worked out by hand
  // from the masks (Codec Specification, sections 2 and 13.2). W = 4 and
  // I = 1 fit from P = 8 in both builds. The reference function must agree
  // with each hand code.
  typedef struct {
    int    z;
    word_t masks;
    int    p;
    int    code;
  } punct_case_t;

  task automatic apply_masks(input int z, input word_t masks, input int p, input int code,
                             input string name);
    word_t status;
    cfg_t  previous;

    previous = dec_ctrl.pending;
    write_reg(IRQ_STATUS, 32'h3F);
    write_reg(COMMAND, 32'h3);
    read_reg(STATUS, status);
    expect_equal({name, " decoder code"}, status & 32'hF, word_t'(code));
    expect_equal({name, " encoder code"}, (status >> 4) & 32'hF, variant ? word_t'(code) : 32'hF);
    check_reg(IRQ_STATUS, word_t'(code != 0));
    if (code == 0) begin
      check(
          dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.pm === punct_set_t'(masks) &&
            dec_ctrl.pending.z === Z_W'(z) && dec_ctrl.pending.p === P_W'(p),
          {name, " accepted but its masks, Z or P are not pending"});
      check(!variant || enc_ctrl.pending === dec_ctrl.pending, {name, " not encoder pending"});
    end else begin
      check(dec_ctrl.pending === previous, {name, " refused but changed the pending set"});
    end
  endtask

  task automatic test_punct_rules();
    punct_case_t cases     [$];
    punct_case_t item;
    int unsigned reference;
    string       name;

    // verilog_format: off
    cases = '{
      // Z = M, 3Q = 12: at most Q sent in every phase, then more than Q
      '{Z4, 32'h55AA_55AA, 11, 11},
      '{Z4, 32'h55AA_55AA, 12, 0},
      '{Z4, 32'hFEFE_FEFE, 11, 11},
      '{Z4, 32'hFEFE_FEFE, 12, 0},
      '{Z4, 32'h7FBF_DFEF, 12, 0},
      '{Z4, 32'h152A_152A, 12, 11},
      '{Z4, 32'h152A_152A, 13, 0},
      '{Z4, 32'h050A_050A, 13, 11},
      '{Z4, 32'h050A_050A, 14, 0},
      '{Z4, 32'h0102_0102, 14, 11},
      '{Z4, 32'h0102_0102, 15, 0},
      '{Z4, 32'hFEFE_FE00, 15, 11},
      '{Z4, 32'hFEFE_FE00, 16, 0},
      '{Z4, 32'h0000_0000, 15, 11},
      '{Z4, 32'h0000_0000, 16, 0},

      // Z = M, a phase with no parity beat sent, and the beat rule first
      '{Z4, 32'hFFFF_FFFF, 16, 12},
      '{Z4, 32'hFFFF_FFFF, 255, 12},
      '{Z4, 32'h00FF_0000, 16, 12},
      '{Z4, 32'h00FF_0000, 15, 11},
      '{Z4, 32'hFF55_AA55, 12, 12},
      '{Z4, 32'hFF55_AA55, 11, 11},
      '{Z4, 32'h7F7F_7F7F, 11, 11},
      '{Z4, 32'h7F7F_7F7F, 12, 0},

      // Z = 3M/4, 3Q = 9, bits 7:6 ignored
      '{Z3, 32'h152A_152A, 8, 11},
      '{Z3, 32'h152A_152A, 9, 0},
      '{Z3, 32'hD5EA_D5EA, 8, 11},
      '{Z3, 32'hD5EA_D5EA, 9, 0},
      '{Z3, 32'h0A05_0A05, 9, 11},
      '{Z3, 32'h0A05_0A05, 10, 0},
      '{Z3, 32'hC0C0_C0C0, 11, 11},
      '{Z3, 32'hC0C0_C0C0, 12, 0},
      '{Z3, 32'h3F00_0000, 12, 12},
      '{Z3, 32'hFF3E_3D3B, 12, 12},
      '{Z3, 32'h7F3E_3D3B, 9, 12},
      '{Z3, 32'hBF3E_3D3B, 8, 11},
      '{Z3, 32'h3E3E_3D3B, 9, 0},

      // Z = M/2, 3Q = 6 and 2Q + n_max at most 8, bits 7:4 ignored
      '{Z2, 32'h0000_0000, 8, 0},
      '{Z2, 32'hF0F0_F0F0, 8, 0},
      '{Z2, 32'h0F00_0000, 8, 12},
      '{Z2, 32'h00FF_0000, 8, 12},
      '{Z2, 32'hF7FB_FDFE, 8, 0},
      '{Z2, 32'hF7FB_FDFF, 8, 12},
      '{Z2, 32'hFFFF_FFFF, 7, 3},

      // Z = M/4, 3Q = 3, bits 7:2 ignored
      '{Z1, 32'hFCFC_FCFC, 8, 0},
      '{Z1, 32'hFEFD_FEFD, 8, 0},
      '{Z1, 32'h0003_0000, 8, 12},
      '{Z1, 32'h0300_0000, 8, 12},
      '{Z1, 32'hFFFF_FFFF, 8, 12}
    };
    // verilog_format: on

    write_set(4, 1, 16, 64, 3, 4, Z4);
    foreach (cases[n]) begin
      item = cases[n];
      write_table(table_below(item.z, -1));
      reference = expected_code(4, 1, item.p, 64, 3, 4, item.z, shadow_table, item.masks);
      name = $sformatf("Z %0d PM %h P %0d", item.z, item.masks, item.p);
      check(reference == item.code, $sformatf(
            "%s: reference code %0d, hand code %0d", name, reference, item.code));

      // The masks are written first or last, so both loads of the beat terms
      // meet an APPLY
      if (n % 2 == 0) begin
        write_reg(CFG_PM, item.masks);
        write_reg(CFG_P, word_t'(item.p));
        write_reg(CFG_Z, word_t'(item.z));
      end else begin
        write_reg(CFG_Z, word_t'(item.z));
        write_reg(CFG_P, word_t'(item.p));
        write_reg(CFG_PM, item.masks);
      end
      apply_masks(item.z, item.masks, item.p, item.code, name);
    end

    // A Z write alone changes the counts of the masks in place
    write_table(table_below(Z1, -1));
    write_reg(CFG_P, 32'd12);
    write_reg(CFG_PM, 32'h55AA_55AA);
    write_reg(CFG_Z, word_t'(Z4));
    apply_masks(Z4, 32'h55AA_55AA, 12, 0, "member 4 at Z = M, P 12");
    write_reg(CFG_Z, word_t'(Z3));
    apply_masks(Z3, 32'h55AA_55AA, 12, 0, "member 4 masks at Z = 3M/4, P 12");
    write_reg(CFG_P, 32'd8);
    apply_masks(Z3, 32'h55AA_55AA, 8, 11, "member 4 masks at Z = 3M/4, P 8");
    write_reg(CFG_Z, word_t'(Z1));
    apply_masks(Z1, 32'h55AA_55AA, 8, 0, "member 4 masks at Z = M/4, P 8");
    write_reg(CFG_PM, 32'h5503_55AA);
    apply_masks(Z1, 32'h5503_55AA, 8, 12, "phase 2 mask 03 at Z = M/4");
    write_reg(CFG_Z, word_t'(Z2));
    apply_masks(Z2, 32'h5503_55AA, 8, 0, "phase 2 mask 03 at Z = M/2");
    write_reg(CFG_Z, word_t'(Z4));
    apply_masks(Z4, 32'h5503_55AA, 8, 11, "phase 2 mask 03 at Z = M, P 8");

    // Masks alone differ between two APPLYs, and each side keeps its own
    write_reg(CFG_P, 32'd16);
    write_reg(CFG_PM, 32'h0102_0102);
    write_reg(COMMAND, 32'h3);
    write_reg(CFG_PM, 32'h55AA_55AA);
    check(dec_ctrl.pending.pm === punct_set_t'(32'h0102_0102),
          "shadow mask write changed the pending set");
    write_reg(COMMAND, 32'h1);
    check(dec_ctrl.pending.pm === punct_set_t'(32'h55AA_55AA), "APPLY_DEC did not capture masks");
    check(!variant || enc_ctrl.pending.pm === punct_set_t'(32'h0102_0102),
          "APPLY_DEC changed the encoder masks");
    write_reg(COMMAND, 32'h2);
    check(!variant || enc_ctrl.pending.pm === punct_set_t'(32'h55AA_55AA),
          "APPLY_ENC did not capture masks");

    // Back to the reset masks with an accepted set, so both codes read OK
    write_table(SHIPPED_TABLE);
    write_reg(CFG_PM, 32'h0);
    write_set(8, 2, 16, 64, 3);
    write_reg(COMMAND, 32'h3);
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  task automatic test_apply_take();
    word_t data;
    logic  error;

    // Take alone clears the pending set and raises DEC_TAKE
    write_reg(IRQ_STATUS, 32'h3F);
    write_set(6, 2, 16, 64, 3);
    write_reg(COMMAND, 32'h1);
    @(negedge clk);
    dec_status.take        = 1'b1;
    dec_status.frame_start = 1'b1;
    pulse_cycle();
    check(dec_ctrl.pending_valid === 1'b0, "take did not clear the pending set");
    check_reg(IRQ_STATUS, 32'h1 << IRQ_DEC_TAKE);

    // APPLY in the clock of a take keeps its new set pending
    write_reg(COMMAND, 32'h1);
    write_reg(CFG_P, 32'd40);
    apb_setup(1'b1, COMMAND, 32'h1, 4'hF);
    apb_enable();
    dec_status.take        = 1'b1;
    dec_status.frame_start = 1'b1;
    check(dec_ctrl.pending.p === P_W'(16), "taken set is not the earlier one");
    apb_complete(data, error);
    check(dec_ctrl.pending_valid === 1'b1 && dec_ctrl.pending.p === P_W'(40),
          "APPLY in the clock of a take lost its set");

    // Refused APPLY in the clock of a take does not keep the old set
    write_reg(CFG_W, 32'd2);
    apb_setup(1'b1, COMMAND, 32'h1, 4'hF);
    apb_enable();
    dec_status.take        = 1'b1;
    dec_status.frame_start = 1'b1;
    apb_complete(data, error);
    check(dec_ctrl.pending_valid === 1'b0, "refused APPLY kept a taken set pending");
    check_reg(STATUS,
              32'h1 | (variant ? 32'h00 : 32'hF0) | (word_t'(variant) << 9) |
              (word_t'(dec_status.idle) << 10));
    write_set(6, 2, 16, 64, 3);

    // Encoder take, variant A only
    if (variant) begin
      write_reg(COMMAND, 32'h2);
      check(enc_ctrl.pending_valid === 1'b1, "encoder APPLY not pending");
      @(negedge clk);
      enc_status.take        = 1'b1;
      enc_status.frame_start = 1'b1;
      pulse_cycle();
      check(enc_ctrl.pending_valid === 1'b0, "encoder take did not clear its pending set");
    end
  endtask

  task automatic test_counters();
    word_t data;
    logic  error;

    // Every source
    write_reg(IRQ_STATUS, 32'h3F);
    @(negedge clk);
    set_stats(3, 9);
    dec_status.cadence_err = 1'b1;
    dec_status.recon_drop  = 1'b1;
    dec_status.skipped     = SKIP_W'(R);
    enc_status.late_beats  = LATE_W'(HD_BEATS);
    enc_status.last_err    = 1'b1;
    pulse_cycle();
    @(negedge clk);
    set_stats(0, 4);
    dec_status.skipped = SKIP_W'(1);
    pulse_cycle();
    check_reg(CNT_POSITIONS, 32'd2);
    check_reg(CNT_CORRECTED, 32'd13);
    check_reg(CNT_UNSAT, 32'd3);
    check_reg(CNT_CADENCE, 32'd1);
    check_reg(CNT_RECON_DROP, 32'd1);
    check_reg(CNT_UNSAT_POS, 32'd1);
    check_reg(CNT_ENC_LATE, variant ? 32'(HD_BEATS) : 32'd0);
    check_reg(CNT_ENC_LAST, variant ? 32'd1 : 32'd0);
    check_reg(CNT_SKIP, word_t'(R + 1));
    check_reg(IRQ_STATUS,
              (32'h1 << IRQ_CADENCE) | (32'h1 << IRQ_RECON) | (32'h1 << IRQ_UNSAT) |
              (word_t'(variant) << IRQ_ENC_ERR));

    // Skips set no IRQ_STATUS bit and leave irq low with every bit enabled
    write_reg(IRQ_STATUS, 32'h3F);
    write_reg(IRQ_ENABLE, 32'h3F);
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      dec_status.skipped = SKIP_W'(R);
      pulse_cycle();
      check(irq === 1'b0, "irq high after a skip");
    end
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq high after skips");
    check_reg(IRQ_STATUS, 32'h0);
    check_reg(CNT_SKIP, word_t'(5 * R + 1));
    write_reg(IRQ_ENABLE, 32'h0);

    // CNT_SKIP cleared in the clock of a skip keeps that skip, and a write
    // with any PSTRB clears it
    apb_setup(1'b1, CNT_SKIP, 32'h0, 4'h0);
    apb_enable();
    dec_status.skipped = SKIP_W'(R);
    apb_complete(data, error);
    check(error === 1'b0, "PSLVERR on a CNT_SKIP write");
    check_reg(CNT_SKIP, word_t'(R));
    write_reg(CNT_SKIP, 32'h1234_5678, 4'b0010);
    check_reg(CNT_SKIP, 32'h0);

    // CNT_SKIP saturates and a clear with a skip leaves that skip
    preset_counter(SKIP_INDEX, 32'hFFFF_FFFE);
    @(negedge clk);
    dec_status.skipped = SKIP_W'(R);
    pulse_cycle();
    check_reg(CNT_SKIP, 32'hFFFF_FFFF);
    @(negedge clk);
    dec_status.skipped = SKIP_W'(R);
    pulse_cycle();
    check_reg(CNT_SKIP, 32'hFFFF_FFFF);
    apb_setup(1'b1, CNT_SKIP, 32'hFFFF_FFFF, 4'hF);
    apb_enable();
    dec_status.skipped = SKIP_W'(1);
    apb_complete(data, error);
    check_reg(CNT_SKIP, 32'd1);
    write_reg(CNT_SKIP, 32'h0);

    // Clear in the clock of an increment keeps the increment
    apb_setup(1'b1, CNT_CORRECTED, 32'hDEAD_BEEF, 4'hF);
    apb_enable();
    set_stats(5, 7);
    apb_complete(data, error);
    check_reg(CNT_CORRECTED, 32'd7);
    check_reg(CNT_UNSAT, 32'd8);
    write_reg(CNT_UNSAT, 32'h0);
    check_reg(CNT_UNSAT, 32'd0);

    // Clear whatever PSTRB holds
    preset_counter(0, 32'h1234_5678);
    write_reg(CNT_POSITIONS, 32'h0, 4'b0101);
    check_reg(CNT_POSITIONS, 32'h0000_0000);
    preset_counter(0, 32'h1234_5678);
    write_reg(CNT_POSITIONS, 32'h0, 4'b0000);
    check_reg(CNT_POSITIONS, 32'h0000_0000);

    // Saturation, started close to the top
    preset_counter(1, 32'hFFFF_FFF0);
    @(negedge clk);
    set_stats(0, 2 * M);
    pulse_cycle();
    check_reg(CNT_CORRECTED, 32'hFFFF_FFFF);
    @(negedge clk);
    set_stats(0, 1);
    pulse_cycle();
    check_reg(CNT_CORRECTED, 32'hFFFF_FFFF);

    // Clear of a saturated counter with an increment
    apb_setup(1'b1, CNT_CORRECTED, 32'h0, 4'hF);
    apb_enable();
    set_stats(0, 2);
    apb_complete(data, error);
    check_reg(CNT_CORRECTED, 32'd2);
  endtask

  // Back-to-back positions, or skipped issues when skip is set, on a counter
  // preset to base, with a read or, at clear_access, a clearing write in
  // every other cycle from phase on. Every read is checked against the
  // counter as held in its cycle, which takes each count two cycles after its
  // event and a clear one cycle after its access, the clear first.
  task automatic counter_stream(input word_t base, input int cycles, input int phase,
                                input int clear_access, input int unsigned max_increment,
                                input bit skip = 1'b0);
    int unsigned        increments[];
    word_t              held      [];
    logic        [32:0] sum;
    bit                 setup;
    bit                 access;
    word_t              data;
    addr_t              counter;
    string              name;

    counter    = skip ? CNT_SKIP : CNT_CORRECTED;
    name       = skip ? "CNT_SKIP" : "CNT_CORRECTED";
    increments = new[cycles];
    held       = new[cycles];
    foreach (increments[c]) increments[c] = $urandom_range(0, max_increment);
    increments[0]        = (max_increment > 8) ? $urandom_range(8, max_increment) : max_increment;
    increments[cycles-2] = 0;
    increments[cycles-1] = 0;
    for (int c = 0; c < cycles; c++) begin
      held[c] = (c == 0) ? base : held[c-1];
      if ((c >= 1) && (c - 1 == clear_access)) begin
        held[c] = '0;
      end
      if (c >= 2) begin
        sum     = {1'b0, held[c]} + 33'(increments[c-2]);
        held[c] = sum[32] ? '1 : sum[31:0];
      end
    end

    preset_counter(skip ? SKIP_INDEX : 1, base);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      clear_events();
      if (skip) begin
        dec_status.skipped = SKIP_W'(increments[c]);
      end else begin
        set_stats(0, increments[c]);
      end
      setup           = (c >= phase) && ((c - phase) % 2 == 0) && (c + 1 < cycles - 2);
      access          = (c > phase) && ((c - phase) % 2 == 1) && (c < cycles - 2);
      apb_req.psel    = setup || access;
      apb_req.penable = access;
      apb_req.pwrite  = (c + 1 == clear_access) || (c == clear_access);
      apb_req.paddr   = counter;
      apb_req.pwdata  = 32'hFFFF_FFFF;
      apb_req.pstrb   = 4'hF;
      #(PERIOD / 2 - 1);
      if (access && !apb_req.pwrite) begin
        data = apb_rsp.prdata;
        expect_equal($sformatf("%s from %h, cycle %0d", name, base, c), data, held[c]);
      end
    end
    @(negedge clk);
    clear_events();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    check_reg(counter, held[cycles-1]);
  endtask

  task automatic test_counter_carries();
    // Carries out of the low twelve bits, read in the cycle of the carry and
    // the cycles after it
    for (int phase = 0; phase < 2; phase++) begin
      counter_stream(32'h0000_0FC0, 24, phase, -1, 2 * M);
      counter_stream(32'h0001_2FF8, 12, phase, -1, 2 * M);
      counter_stream(32'h7FFF_FFE0, 16, phase, -1, 2 * M);
    end

    // A clear in the cycle that makes a carry, in the cycle that holds it,
    // and later
    counter_stream(32'h0000_0FFF, 12, 0, 1, 2 * M);
    counter_stream(32'h0000_0FFF, 12, 1, 2, 2 * M);
    counter_stream(32'h0000_0FF8, 12, 1, 4, 2 * M);

    // The last carry into the high part, then saturation and a clear
    counter_stream(32'hFFFF_EFF0, 16, 0, -1, 2 * M);
    counter_stream(32'hFFFF_EFF0, 16, 1, -1, 2 * M);
    counter_stream(32'hFFFF_FFF0, 24, 0, -1, 2 * M);
    counter_stream(32'hFFFF_FFE0, 24, 1, 16, 2 * M);
    write_reg(CNT_CORRECTED, 32'h0);

    // The same on CNT_SKIP, whose increments are 0 to R: carries, clears
    // around a carry, the last carry into the high part and saturation
    for (int phase = 0; phase < 2; phase++) begin
      counter_stream(32'h0000_0FF8, 24, phase, -1, R, 1'b1);
      counter_stream(32'hFFFF_EFFA, 16, phase, -1, R, 1'b1);
      counter_stream(32'hFFFF_FFF8, 32, phase, -1, R, 1'b1);
    end
    counter_stream(32'h0000_0FFF, 12, 0, 1, R, 1'b1);
    counter_stream(32'h0000_0FFF, 12, 1, 2, R, 1'b1);
    counter_stream(32'hFFFF_FFFC, 24, 1, 14, R, 1'b1);
    write_reg(CNT_SKIP, 32'h0);
  endtask

  task automatic test_interrupts();
    word_t data;
    logic  error;

    write_reg(IRQ_STATUS, 32'h3F);
    check_reg(IRQ_STATUS, 32'h0);
    write_reg(IRQ_ENABLE, 32'hFFFF_FFFF);
    check_reg(IRQ_ENABLE, 32'h3F);

    // irq follows the status bit from the clock after the event
    @(negedge clk);
    dec_status.cadence_err = 1'b1;
    #1;
    check(irq === 1'b0, "irq not registered");
    pulse_cycle();
    check(irq === 1'b1, "irq low with CADENCE set and enabled");

    // W1C in the clock of a setting event leaves the bit set
    apb_setup(1'b1, IRQ_STATUS, 32'h2, 4'hF);
    apb_enable();
    dec_status.cadence_err = 1'b1;
    apb_complete(data, error);
    check_reg(IRQ_STATUS, 32'h2);

    // W1C without strobe on byte 0 does nothing
    write_reg(IRQ_STATUS, 32'h2, 4'b1110);
    check_reg(IRQ_STATUS, 32'h2);

    // Disable masks irq, enable restores it
    write_reg(IRQ_ENABLE, 32'h0);
    #1;
    check(irq === 1'b0, "irq high with IRQ_ENABLE zero");
    write_reg(IRQ_ENABLE, 32'h2);
    #1;
    check(irq === 1'b1, "irq low after enabling a set bit");
    write_reg(IRQ_STATUS, 32'h2);
    #1;
    check(irq === 1'b0, "irq high after clearing its bit");

    // REFUSED and ENC_ERR
    write_reg(IRQ_ENABLE, 32'h3F);
    write_reg(CFG_T, 32'd0);
    write_reg(COMMAND, 32'h1);
    read_reg(IRQ_STATUS, data);
    expect_equal("REFUSED bit", data, 32'h1);
    write_reg(CFG_T, 32'd3);
    @(negedge clk);
    enc_status.last_err = 1'b1;
    pulse_cycle();
    check_reg(IRQ_STATUS, 32'h1 | (word_t'(variant) << IRQ_ENC_ERR));
    write_reg(IRQ_STATUS, 32'h3F);
    write_reg(IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_strobes_and_errors();
    word_t data;
    word_t z_field;

    // Byte strobes on a two-byte field
    write_reg(CFG_L, 32'h0000_02AB, 4'b0001);
    check_reg(CFG_L, 32'h0000_00AB);
    write_reg(CFG_L, 32'h0000_0300, 4'b0010);
    check_reg(CFG_L, 32'h0000_03AB);
    write_reg(CFG_L, 32'h0000_0040, 4'b0000);
    check_reg(CFG_L, 32'h0000_03AB);
    write_reg(CFG_L, 32'hFFFF_0040, 4'b1101);
    check_reg(CFG_L, 32'h0000_0340);
    write_reg(CFG_L, 32'd64);

    // Bits above a field are dropped, CFG_W holds bits 4:0
    write_reg(CFG_W, 32'hFFFF_FFF7);
    check_reg(CFG_W, 32'h17);
    write_reg(CFG_W, 32'h0000_0010);
    check_reg(CFG_W, 32'h10);
    write_reg(CFG_W, 32'h0000_00EF, 4'b0001);
    check_reg(CFG_W, 32'h0F);
    write_reg(CFG_W, 32'h0000_001F, 4'b1110);
    check_reg(CFG_W, 32'h0F);
    write_reg(CFG_W, 32'd8);
    write_reg(CFG_J, 32'hFFFF_FFFB);
    check_reg(CFG_J, 32'd3);
    write_reg(CFG_J, 32'h0000_0004, 4'b1110);
    check_reg(CFG_J, 32'd3);
    write_reg(CFG_J, 32'h0000_0004);
    check_reg(CFG_J, 32'd4);
    write_reg(TABLE + 12'h04, 32'hFFFF_FFFF);
    check_reg(TABLE + 12'h04, word_t'(M - 1));
    write_reg(TABLE + 12'h04, 32'h0, 4'b1110);
    check_reg(TABLE + 12'h04, word_t'(M - 1));
    write_reg(TABLE + 12'h04, word_t'(SHIPPED_TABLE[0][0][1]));
    write_reg(CFG_Z, 32'hFFFF_FFFF ^ word_t'((1 << Z_BITS) - 1) | word_t'(Z2));
    check_reg(CFG_Z, word_t'(Z2));
    write_reg(CFG_Z, 32'hFFFF_FFFF);
    check_reg(CFG_Z, word_t'((1 << Z_BITS) - 1));

    // At M = 256 the field reaches byte 1, so the strobes below split it
    z_field = strobed(word_t'((1 << Z_BITS) - 1), word_t'(Z1), 4'b1110, Z_BITS);
    write_reg(CFG_Z, word_t'(Z1), 4'b1110);
    check_reg(CFG_Z, z_field);
    z_field = strobed(z_field, word_t'(Z1), 4'b0001, Z_BITS);
    write_reg(CFG_Z, word_t'(Z1), 4'b0001);
    check_reg(CFG_Z, z_field);
    write_reg(CFG_Z, word_t'(M));
    check_reg(CFG_Z, word_t'(M));

    // CFG_ES holds bit 0 alone
    write_reg(CFG_ES, 32'hFFFF_FFFE);
    check_reg(CFG_ES, 32'h0);
    write_reg(CFG_ES, 32'hFFFF_FFFF);
    check_reg(CFG_ES, 32'h1);
    write_reg(CFG_ES, 32'h0, 4'b1110);
    check_reg(CFG_ES, 32'h1);
    write_reg(CFG_ES, 32'h0000_0100, 4'b0011);
    check_reg(CFG_ES, 32'h0);
    write_reg(CFG_ES, 32'h1, 4'b0001);
    check_reg(CFG_ES, 32'h1);
    write_reg(CFG_ES, 32'h0);
    check_reg(CFG_ES, 32'h0);

    // CFG_PM stores every bit of all four bytes, one strobe per mask
    write_reg(CFG_PM, 32'hFFFF_FFFF);
    check_reg(CFG_PM, 32'hFFFF_FFFF);
    write_reg(CFG_PM, 32'h1234_5678, 4'b0001);
    check_reg(CFG_PM, 32'hFFFF_FF78);
    write_reg(CFG_PM, 32'h1234_5678, 4'b0100);
    check_reg(CFG_PM, 32'hFF34_FF78);
    write_reg(CFG_PM, 32'hA5A5_A5A5, 4'b0000);
    check_reg(CFG_PM, 32'hFF34_FF78);
    write_reg(CFG_PM, 32'h00C3_5A00, 4'b1010);
    check_reg(CFG_PM, 32'h0034_5A78);
    write_reg(CFG_PM, 32'h8000_0001);
    check_reg(CFG_PM, 32'h8000_0001);
    write_reg(CFG_PM, 32'h0);
    check_reg(CFG_PM, 32'h0);

    // CTRL bits
    write_reg(CTRL, 32'h4);
    check_reg(CTRL, 32'h4);
    check(dec_ctrl.enable === 1'b0 && dec_ctrl.sync_set === 1'b1 && enc_ctrl.enable === 1'b0,
          "CTRL outputs do not follow CTRL");
    write_reg(CTRL, 32'h7, 4'b0000);
    check_reg(CTRL, 32'h4);
    write_reg(CTRL, 32'h3);
    check_reg(CTRL, variant ? 32'h3 : 32'h1);
    check(enc_ctrl.enable === variant, "ENC_EN output wrong");

    // COMMAND without strobe on byte 0 applies nothing
    write_reg(IRQ_STATUS, 32'h3F);
    write_reg(CFG_W, 32'd2);
    write_reg(COMMAND, 32'h3, 4'b1110);
    check_reg(IRQ_STATUS, 32'h0);
    write_reg(CFG_W, 32'd8);

    // Unlisted addresses, the word after CNT_SKIP among them
    check_reg(12'h060, 32'h0, 1'b1);
    check_reg(12'h07C, 32'h0, 1'b1);
    check_reg(12'h0A4, 32'h0, 1'b1);
    check_reg(12'h0FC, 32'h0, 1'b1);
    check_reg(12'h180, 32'h0, 1'b1);
    check_reg(12'hFFC, 32'h0, 1'b1);
    write_reg(12'h0A4, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(12'h180, 32'hFFFF_FFFF, 4'hF, 1'b1);

    // CFG_ES and CNT_SKIP are listed
    check_reg(CFG_ES, 32'h0);
    check_reg(CNT_SKIP, 32'h0);
    write_reg(CNT_SKIP, 32'hFFFF_FFFF);

    // Read-only registers
    write_reg(ID, 32'h0, 4'hF, 1'b1);
    write_reg(PARAM, 32'h0, 4'hF, 1'b1);
    write_reg(STATUS, 32'h0, 4'hF, 1'b1);
    write_reg(DEC_ACTIVE, 32'h0, 4'hF, 1'b1);
    write_reg(DEC_ACTIVE_L, 32'h0, 4'hF, 1'b1);
    write_reg(ENC_ACTIVE, 32'h0, 4'hF, 1'b1);
    write_reg(ENC_ACTIVE_L, 32'h0, 4'hF, 1'b1);
    write_reg(DEC_ACTIVE_PM, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(ENC_ACTIVE_PM, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(VERSION, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(CAPABILITY, 32'h0, 4'hF, 1'b1);
    write_reg(CAPABILITY, 32'hFFFF_FFFF, 4'b0010, 1'b1);
    check_reg(ID, ID_VALUE);
    check_reg(PARAM, param_value());
    check_reg(VERSION, RELEASE);
    check_reg(CAPABILITY, capability_value());
    check_reg(DEC_ACTIVE_PM, 32'h0);
    check_reg(ENC_ACTIVE_PM, 32'h0);
    check_reg(CFG_PM, 32'h0);

    // Bits 1:0 of the address are ignored
    check_reg(ID + 12'h3, ID_VALUE);
    read_reg(COMMAND, data);
    expect_equal("COMMAND read", data, 32'h0);
  endtask

  task automatic test_applied_sets();
    word_t data;

    dec_status.applied   = CFG_RESET;
    dec_status.applied.w = W_W'(7);
    dec_status.applied.i = I_W'(5);
    dec_status.applied.t = T_W'(4);
    dec_status.applied.p = P_W'(200);
    dec_status.applied.l = L_W'(500);
    dec_status.applied.j = J_W'(3);
    dec_status.applied.z = Z_W'(Z2);
    enc_status.applied   = CFG_RESET;
    enc_status.applied.z = Z_W'(Z3);
    enc_status.applied.w = W_W'(8);
    enc_status.applied.i = I_W'(1);
    enc_status.applied.t = T_W'(2);
    enc_status.applied.p = P_W'(255);
    enc_status.applied.l = L_W'(16);
    check_reg(DEC_ACTIVE, 32'h00C8_3457);
    check_reg(DEC_ACTIVE_L, 32'd500 | (word_t'(Z2) << ACTIVE_Z));
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_4218 : 32'h0);
    check_reg(ENC_ACTIVE_L, variant ? 32'd16 | (word_t'(Z3) << ACTIVE_Z) : 32'h0);
    dec_status.applied.z = Z_W'(Z1);
    enc_status.applied.z = Z_W'(M);
    check_reg(DEC_ACTIVE_L, 32'd500 | (word_t'(Z1) << ACTIVE_Z));
    check_reg(ENC_ACTIVE_L, variant ? 32'd16 | (word_t'(M) << ACTIVE_Z) : 32'h0);
    dec_status.applied.j = J_W'(4);
    enc_status.applied.j = J_W'(3);
    check_reg(DEC_ACTIVE, 32'h00C8_4457);
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_3218 : 32'h0);

    // W[3:0] in bits 3:0 and W[4] in bit 11
    dec_status.applied.w = W_W'(16);
    enc_status.applied.w = W_W'(15);
    check_reg(DEC_ACTIVE, 32'h00C8_4C50);
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_321F : 32'h0);
    dec_status.applied.w = W_W'(31);
    enc_status.applied.w = W_W'(16);
    check_reg(DEC_ACTIVE, 32'h00C8_4C5F);
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_3A10 : 32'h0);
    dec_status.applied.w = W_W'(8);
    check_reg(DEC_ACTIVE, 32'h00C8_4458);
    read_reg(DEC_ACTIVE, data);
    expect_equal("DEC_ACTIVE W[4]", (data >> ACTIVE_W4) & 32'h1, 32'h0);

    // ES in bit 15 of each side, apart from the other side
    dec_status.applied.es = 1'b1;
    check_reg(DEC_ACTIVE, 32'h00C8_C458);
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_3A10 : 32'h0);
    check_reg(DEC_ACTIVE_L, 32'd500 | (word_t'(Z1) << ACTIVE_Z));
    enc_status.applied.es = 1'b1;
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_BA10 : 32'h0);
    check_reg(ENC_ACTIVE_L, variant ? 32'd16 | (word_t'(M) << ACTIVE_Z) : 32'h0);
    dec_status.applied.es = 1'b0;
    read_reg(DEC_ACTIVE, data);
    expect_equal("DEC_ACTIVE ES", (data >> ACTIVE_ES) & 32'h1, 32'h0);
    read_reg(ENC_ACTIVE, data);
    expect_equal("ENC_ACTIVE ES", (data >> ACTIVE_ES) & 32'h1, word_t'(variant));

    // Masks of each side, apart from the other side and the other fields
    dec_status.applied.pm = punct_set_t'(32'h0155_AA80);
    check_reg(DEC_ACTIVE_PM, 32'h0155_AA80);
    check_reg(ENC_ACTIVE_PM, 32'h0);
    check_reg(DEC_ACTIVE, 32'h00C8_4458);
    enc_status.applied.pm = punct_set_t'(32'hFF00_7F02);
    check_reg(ENC_ACTIVE_PM, variant ? 32'hFF00_7F02 : 32'h0);
    check_reg(DEC_ACTIVE_PM, 32'h0155_AA80);
    check_reg(ENC_ACTIVE, variant ? 32'h00FF_BA10 : 32'h0);
    dec_status.applied.pm = punct_set_t'(32'hFFFF_FFFF);
    check_reg(DEC_ACTIVE_PM, 32'hFFFF_FFFF);
    dec_status.applied = CFG_RESET;
    enc_status.applied = CFG_RESET;
    check_reg(DEC_ACTIVE_PM, 32'h0);
    check_reg(ENC_ACTIVE_PM, 32'h0);

    dec_status.idle      = 1'b0;
    dec_status.wait_idle = 1'b1;
    read_reg(STATUS, data);
    expect_equal("STATUS idle and wait", data & 32'hC00, 32'h800);
    dec_status.idle      = 1'b1;
    dec_status.wait_idle = 1'b0;
    read_reg(STATUS, data);
    expect_equal("STATUS idle and wait", data & 32'hC00, 32'h400);
  endtask

  task automatic test_reset_mid_traffic();
    word_t data;
    logic  error;

    write_set(8, 3, 100, 300, 4, 3);
    write_reg(CFG_PM, 32'h55AA_55AA);
    write_reg(COMMAND, 32'h3);
    check(dec_ctrl.pending.pm === punct_set_t'(32'h55AA_55AA), "masks not pending before reset");
    write_reg(IRQ_ENABLE, 32'h3F);
    write_reg(CTRL, 32'h4);
    write_reg(TABLE + 12'h10, 32'h1);

    // Reset lands in the access cycle of a write with events
    apb_setup(1'b1, CFG_P, 32'd50, 4'hF);
    apb_enable();
    set_stats(2, 2);
    dec_status.cadence_err = 1'b1;
    rst_n                  = 1'b0;
    apb_complete(data, error);
    check(error === 1'b0 && irq === 1'b0 && dec_ctrl.pending_valid === 1'b0,
          "reset in mid-traffic left state behind");
    @(negedge clk);
    rst_n = 1'b1;
    check_reset_values();
  endtask

  // Delays from the register file inputs (Deming-LDPC Interface, section
  // 4.6). The encoder presents its events in their own cycle, the line events
  // reach these inputs one cycle after their line cycle and the position
  // counts come with the first output beat, so the expected delays are the
  // encoder rows of the table and the line rows less one.
  // verilog_format: off
  localparam int EV_CADENCE  = 0;
  localparam int EV_RECON    = 1;
  localparam int EV_STATS    = 2;
  localparam int EV_DEC_TAKE = 3;
  localparam int EV_ENC_LATE = 4;
  localparam int EV_ENC_LAST = 5;
  localparam int EV_ENC_TAKE = 6;
  localparam int EV_SKIP     = 7;
  localparam int EV_CAD_SKIP = 8;

  // Delay that no event reaches, for a register that must not change
  localparam int NEVER       = 99;
  // verilog_format: on

  function automatic void drive_event(input int kind);
    case (kind)
      EV_CADENCE:  dec_status.cadence_err = 1'b1;
      EV_RECON:    dec_status.recon_drop = 1'b1;
      EV_STATS:    set_stats(3, 5);
      EV_DEC_TAKE: begin
        dec_status.take        = 1'b1;
        dec_status.frame_start = 1'b1;
      end
      EV_ENC_LATE: enc_status.late_beats = LATE_W'(3);
      EV_ENC_LAST: enc_status.last_err = 1'b1;
      EV_ENC_TAKE: begin
        enc_status.take        = 1'b1;
        enc_status.frame_start = 1'b1;
      end
      EV_SKIP:     dec_status.skipped = SKIP_W'(R);
      EV_CAD_SKIP: begin
        dec_status.cadence_err = 1'b1;
        dec_status.skipped     = SKIP_W'(1);
      end
      default:     ;
    endcase
  endfunction

  // One event in cycle e and one read whose access completes in cycle
  // e + offset, with irq sampled in every cycle from e on
  task automatic event_trial(input int kind, input int offset, input addr_t addr,
                             output word_t data, output logic [3:0] irq_from_event);
    for (int c = 0; c <= offset + 2; c++) begin
      @(negedge clk);
      clear_events();
      if (c == 2) begin
        drive_event(kind);
      end
      apb_req.psel    = (c == offset + 1) || (c == offset + 2);
      apb_req.penable = (c == offset + 2);
      apb_req.pwrite  = 1'b0;
      apb_req.paddr   = addr;
      apb_req.pstrb   = 4'h0;
      #(PERIOD / 2 - 1);
      if (c >= 2) begin
        irq_from_event[c-2] = irq;
      end
      if (c == offset + 2) begin
        data = apb_rsp.prdata;
      end
    end
    @(negedge clk);
    clear_events();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic check_event_delay(input int kind, input string name, input addr_t addr,
                                   input word_t mask, input word_t old_value,
                                   input word_t new_value, input int delay, input bit irq_event);
    word_t       data;
    logic  [3:0] irq_from_event;

    for (int offset = 0; offset <= 3; offset++) begin
      // Clean start: bits and counters clear, sets pending on both sides
      write_reg(IRQ_STATUS, 32'h3F);
      for (int k = 0; k < COUNTER_COUNT; k++) begin
        write_reg(CNT_POSITIONS + addr_t'(4 * k), 32'h0);
      end
      write_reg(COMMAND, 32'h3);
      write_reg(IRQ_STATUS, 32'h3F);
      irq_from_event = 'x;

      event_trial(kind, offset, addr, data, irq_from_event);
      expect_equal($sformatf("%s read %0d cycles after the event", name, offset), data & mask,
                   (offset >= delay) ? new_value : old_value);
      if (irq_event) begin
        for (int c = 0; c <= offset; c++) begin
          check(irq_from_event[c] === (c >= delay), $sformatf(
                "%s: irq %b %0d cycles after the event", name, irq_from_event[c], c));
        end
      end
    end
  endtask

  task automatic test_event_cycles();
    word_t data;
    logic  error;

    write_set(6, 2, 16, 64, 3);
    write_reg(IRQ_ENABLE, 32'h3F);

    check_event_delay(EV_CADENCE, "CADENCE bit", IRQ_STATUS, 32'h2, 32'h0, 32'h2, 1, 1'b1);
    check_event_delay(EV_CADENCE, "CNT_CADENCE", CNT_CADENCE, '1, 32'd0, 32'd1, 2, 1'b0);
    check_event_delay(EV_RECON, "RECON_DROP bit", IRQ_STATUS, 32'h4, 32'h0, 32'h4, 1, 1'b1);
    check_event_delay(EV_RECON, "CNT_RECON_DROP", CNT_RECON_DROP, '1, 32'd0, 32'd1, 2, 1'b0);
    check_event_delay(EV_STATS, "UNSAT bit", IRQ_STATUS, 32'h8, 32'h0, 32'h8, 1, 1'b1);
    check_event_delay(EV_STATS, "CNT_POSITIONS", CNT_POSITIONS, '1, 32'd0, 32'd1, 2, 1'b0);
    check_event_delay(EV_STATS, "CNT_CORRECTED", CNT_CORRECTED, '1, 32'd0, 32'd5, 2, 1'b0);
    check_event_delay(EV_STATS, "CNT_UNSAT", CNT_UNSAT, '1, 32'd0, 32'd3, 2, 1'b0);
    check_event_delay(EV_STATS, "CNT_UNSAT_POS", CNT_UNSAT_POS, '1, 32'd0, 32'd1, 2, 1'b0);
    check_event_delay(EV_DEC_TAKE, "DEC_TAKE bit", IRQ_STATUS, 32'h20, 32'h0, 32'h20, 1, 1'b1);
    check_event_delay(EV_DEC_TAKE, "DEC_PENDING", STATUS, 32'h100, 32'h100, 32'h0, 1, 1'b0);

    // A skip is a line event like a cadence error, and it sets no IRQ_STATUS
    // bit
    check_event_delay(EV_SKIP, "CNT_SKIP", CNT_SKIP, '1, 32'd0, word_t'(R), 2, 1'b0);
    check_event_delay(EV_SKIP, "IRQ_STATUS, skip", IRQ_STATUS, '1, 32'h0, 32'h0, NEVER, 1'b1);
    check_event_delay(EV_CAD_SKIP, "CNT_SKIP with a cadence error", CNT_SKIP, '1, 32'd0, 32'd1, 2,
                      1'b0);
    check_event_delay(EV_CAD_SKIP, "CNT_CADENCE with a skip", CNT_CADENCE, '1, 32'd0, 32'd1, 2,
                      1'b0);

    // The encoder rows, variant A only
    if (variant) begin
      check_event_delay(EV_ENC_LATE, "ENC_ERR bit, late beats", IRQ_STATUS, 32'h10, 32'h0, 32'h10,
                        1, 1'b1);
      check_event_delay(EV_ENC_LATE, "CNT_ENC_LATE", CNT_ENC_LATE, '1, 32'd0, 32'd3, 2, 1'b0);
      check_event_delay(EV_ENC_LAST, "ENC_ERR bit, TLAST error", IRQ_STATUS, 32'h10, 32'h0, 32'h10,
                        1, 1'b1);
      check_event_delay(EV_ENC_LAST, "CNT_ENC_LAST", CNT_ENC_LAST, '1, 32'd0, 32'd1, 2, 1'b0);
      check_event_delay(EV_ENC_TAKE, "ENC_PENDING", STATUS, 32'h200, 32'h200, 32'h0, 1, 1'b0);

      // ENC_ACTIVE adds no stage, so the encoder changes its set in the cycle
      // after its take
      apb_setup(1'b0, ENC_ACTIVE, '0, 4'h0);
      apb_enable();
      enc_status.applied.w = W_W'(7);
      apb_complete(data, error);
      expect_equal("ENC_ACTIVE in the cycle of its input", data & 32'hF, 32'd7);
      enc_status.applied = CFG_RESET;
    end

    write_reg(IRQ_ENABLE, 32'h0);
    write_reg(IRQ_STATUS, 32'h3F);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed             = 0;
    failed             = 0;
    variant            = 1'b1;
    apb_req            = '0;
    dec_status         = '0;
    enc_status         = '0;
    dec_status.applied = CFG_RESET;
    enc_status.applied = CFG_RESET;
    dec_status.idle    = 1'b1;
    clear_events();

    // Reset with a falling edge, so a random start state is also reset
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    for (int v = 1; v >= 0; v--) begin
      @(negedge clk);
      variant = v[0];
      rst_n   = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;

      check_reset_values();
      test_access_in_reset();
      test_apply_codes();
      test_apply_random(600);
      test_fit_boundaries();
      test_punct_rules();
      test_apply_take();
      test_counters();
      test_counter_carries();
      test_interrupts();
      test_strobes_and_errors();
      test_applied_sets();
      test_event_cycles();
      test_reset_mid_traffic();
      test_access_in_reset();
      check_reset_values();
    end

    repeat (2) @(negedge clk);
    $display("dmg_regfile_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    $finish;
  end

endmodule
