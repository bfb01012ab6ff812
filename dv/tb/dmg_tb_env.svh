// =============================================================================
// dmg_tb_env.svh : environment, register access and frame traffic helpers
// =============================================================================

class dmg_tb_env;
  virtual dmg_ctl_if               ctl;
  virtual dmg_line_if #(LANES)     line_if;
  virtual dmg_apb_if               apb_if;
  virtual dmg_out_if #(OUT_WIDTH)  out_if;

  dmg_tb_line_driver               line;
  dmg_tb_apb_driver                apb;
  dmg_tb_scoreboard                scoreboard;
  dmg_tb_latency                   latency;
  dmg_tb_coverage                  coverage;
  dmg_tb_stimulus                  stimulus;
  dmg_tb_codec                     codec;

  longint                          budget = 100_000;
  longint                          release_cycle;
  dmg_tb_set                       applied;
  dmg_tb_set                       shadow;
  int                              dec_code = STATUS_NONE;
  int                              shadow_z = M;
  int                              shadow_es;
  bit [31:0]                       shadow_pm;

  // Set once a set with ES = 1 was written since reset, so that tests that
  // never use early stopping keep their register accesses of release 1.3
  bit                              es_used;
  dmg_tb_es_check                  es;

  function new(virtual dmg_ctl_if ctl, virtual dmg_line_if #(LANES) line_if,
               virtual dmg_apb_if apb_if, virtual dmg_out_if #(OUT_WIDTH) out_if);
    this.ctl     = ctl;
    this.line_if = line_if;
    this.apb_if  = apb_if;
    this.out_if  = out_if;
    coverage     = new();
    stimulus     = new();
    line         = new(line_if);
    apb          = new(apb_if);
    latency      = new(ctl, out_if);
    scoreboard   = new(ctl, line_if, apb_if, out_if);
    line.latency     = latency;
    line.coverage    = coverage;
    latency.coverage = coverage;
    applied          = new();
    shadow           = new();
  endfunction

  task start();
    fork
      line.run();
      latency.run();
      scoreboard.run();
      watchdog();
    join_none
    if (es != null) fork
      es.run();
    join_none
    if (codec != null) codec.start();
  endtask

  // The cycle budget, not wall time, detects a hang
  task watchdog();
    forever begin
      @(negedge ctl.clk);
      if (now() > budget) begin
        dmg_tb_log::fail($sformatf("watchdog: cycle budget of %0d spent", budget));
        dmg_tb_log::abort = 1;
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  task cycles(int count);
    repeat (count) @(ctl.drv_cb);
  endtask

  task wait_cycle(longint cycle);
    if (!at_edge()) @(ctl.drv_cb);
    while (now() < cycle) @(ctl.drv_cb);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // rst_n is low from the edge that starts cycle r to the edge that starts
  // r + count, which is the first cycle after reset
  task reset(int count = 3, bit keep_line = 0);
    if (!at_edge()) @(ctl.drv_cb);
    coverage.cg_reset.sample(!line.empty() || !latency.quiet());
    ctl.rst_n <= 1'b0;
    line.on_reset(keep_line);
    if (codec != null) codec.on_reset();
    applied            = new();
    shadow             = new();
    dec_code           = STATUS_NONE;
    shadow_z           = M;
    shadow_es          = 0;
    shadow_pm          = '0;
    es_used            = 0;
    if (es != null) es.on_reset();
    dmg_tb_log::setting = applied.describe();
    repeat (count) @(ctl.drv_cb);
    ctl.rst_n <= 1'b1;
    release_cycle = now();
    if (es != null) es.mark();
    dmg_tb_log::note($sformatf("reset released, cycle %0d is the first after it", release_cycle));
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, longint access_at = -1,
             bit error_expected = 0);
    bit error;
    apb.write(addr, data, strb, error, access_at);
    dmg_tb_log::check(error == error_expected,
                      $sformatf("write 0x%03h: PSLVERR %0b, expected %0b", addr, error, error_expected));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit error_expected = 0,
            input longint access_at = -1);
    bit error;
    apb.read(addr, data, error, access_at);
    dmg_tb_log::check(error == error_expected,
                      $sformatf("read 0x%03h: PSLVERR %0b, expected %0b", addr, error, error_expected));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string what = "",
                  longint access_at = -1);
    bit [31:0] data;
    read(addr, data, 0, access_at);
    dmg_tb_log::check((data & mask) == (expected & mask),
                      $sformatf("%s read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h",
                                what, addr, data, expected, mask));
  endtask

  task expect_status(int code, bit pending, string what = "", bit check_pending = 1);
    bit [31:0] data;
    read(REG_STATUS, data);
    coverage.cg_code.sample(int'(data[3:0]));
    dmg_tb_log::check(data[3:0] == 4'(code) && (!check_pending || data[STATUS_DEC_PENDING] == pending),
                      $sformatf("%s STATUS 0x%08h: DEC_CODE %0d pending %0b, expected %0d pending %0b",
                                what, data, data[3:0], data[STATUS_DEC_PENDING], code, pending));
  endtask

  // CAPABILITY sizes every later set: R, W_MAX = 8R and M. A read that
  // fails or does not describe a possible build fails the test, and sets
  // stay sized for one processor.
  task capability();
    bit [31:0] data;
    int        rows;
    int        w_most;
    read(REG_CAPABILITY, data);
    rows   = int'(data[3:0]);
    w_most = int'(data[12:8]);
    if ((rows == 1 || rows == 2) && w_most == 8 * rows && int'(data[31:16]) == M) begin
      dmg_tb_set::rows   = rows;
      dmg_tb_set::w_most = w_most;
      if (es != null) es.set_rows(rows);
      dmg_tb_log::note($sformatf("CAPABILITY 0x%08h: R = %0d, W_MAX = %0d", data, rows, w_most));
    end else begin
      dmg_tb_log::fail($sformatf("CAPABILITY 0x%08h gives no build of M = %0d", data, M));
    end
  endtask

  // Shadow set and, with apply, APPLY_DEC
  task configure(dmg_tb_set set, bit apply = 1);
    shadow = set;
    write(REG_CFG_W, 32'(set.W));
    write(REG_CFG_I, 32'(set.I));
    write(REG_CFG_P, 32'(set.P));
    write(REG_CFG_L, 32'(set.L));
    write(REG_CFG_T, 32'(set.T));
    write(REG_CFG_J, 32'(set.J));
    // CFG_Z is written only when it changes, so that sets at Z = M make exactly
    // the accesses of a build without it
    if (set.Z != shadow_z) write(REG_CFG_Z, 32'(set.Z));
    shadow_z = set.Z;
    if (set.ES != shadow_es) write(REG_CFG_ES, 32'(set.ES));
    shadow_es = set.ES;
    if (set.ES != 0) es_used = 1;
    if (set.masks_word() != shadow_pm) write(REG_CFG_PM, set.masks_word());
    shadow_pm = set.masks_word();
    for (int n = 0; n < TABLE_ENTRIES; n++) write(REG_TABLE + 12'(4 * n), 32'(set.entry(n)));
    if (apply) begin
      apply_dec();
      expect_status(set.code(), 1'b1, "after APPLY_DEC", set.code() == STATUS_OK);
    end
    coverage.sample_set(set);
  endtask

  task apply_dec(longint access_at = -1);
    write(REG_COMMAND, 32'h1, 4'hF, access_at);
    dec_code = shadow.code();
  endtask

  // STATUS with DEC_CODE of the last APPLY_DEC and no encoder APPLY
  function bit [31:0] status_word(bit pending, bit wait_idle, bit idle);
    return 32'(dec_code) | (32'(STATUS_NONE) << 4) | (32'(pending) << STATUS_DEC_PENDING) |
           (32'(idle) << STATUS_DEC_IDLE) | (32'(wait_idle) << STATUS_DEC_WAIT);
  endfunction

  function void took(dmg_tb_set set);
    applied             = set;
    dmg_tb_log::setting = set.describe();
  endfunction

  // Counter checks against what the line driver and latency checker predict,
  // then a clearing write to every counter
  task check_counters(string what);
    bit [31:0] data;
    read(REG_CNT_POSITIONS, data);
    dmg_tb_log::check(data == 32'(latency.emitted_since_clear),
                      $sformatf("%s: CNT_POSITIONS %0d, %0d positions emitted", what, data,
                                latency.emitted_since_clear));
    read(REG_CNT_CADENCE, data);
    dmg_tb_log::check(data == 32'(line.cadence_expected),
                      $sformatf("%s: CNT_CADENCE %0d, expected %0d", what, data, line.cadence_expected));
    read(REG_CNT_RECON_DROP, data);
    dmg_tb_log::check(data == 32'(line.recon_expected),
                      $sformatf("%s: CNT_RECON_DROP %0d, expected %0d", what, data, line.recon_expected));
    read(REG_CNT_CORRECTED, data);
    read(REG_CNT_UNSAT, data);
    read(REG_CNT_UNSAT_POS, data);
    if (es_used) begin
      read(REG_CNT_SKIP, data);
      if (es != null) begin
        es.check_skip_count(data, what);
        es.checkpoint(what);
      end
    end
    for (int k = 0; k < (es_used ? COUNTER_REGS : 8); k++) write(REG_CNT_POSITIONS + 12'(4 * k), $urandom());
    for (int k = 0; k < (es_used ? COUNTER_REGS : 8); k++)
      expect_reg(REG_CNT_POSITIONS + 12'(4 * k), 0, '1, "cleared counter");
    if (es_used && es != null) es.cleared();
    latency.emitted_since_clear = 0;
    line.cadence_expected       = 0;
    line.recon_expected         = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  function dmg_tb_frame make_frame(dmg_tb_set set, data_kind_e data = DATA_CODEWORD);
    dmg_tb_frame frame = new(set, data);
    frame.noise_case = pick(0, 15);
    return frame;
  endfunction

  function void send(dmg_tb_frame frame);
    stimulus.fill(frame);
    line.send(frame);
  endfunction

  task wait_sent();
    while (!line.empty()) @(ctl.drv_cb);
  endtask

  // Until the frame's start of frame has been on the line
  task wait_started(dmg_tb_frame frame);
    while (!(frame.scheduled && now() > frame.sof_cycle) && !frame.done) @(ctl.drv_cb);
  endtask

  // Every frame sent, every accepted position out, the decoder idle and
  // every counter increment landed
  task wait_quiet();
    wait_sent();
    while (!(line.idle_at(now()) && latency.quiet())) @(ctl.drv_cb);
    while (scoreboard.idle_run <= dmg_model::LONGEST_DELAY) @(ctl.drv_cb);
    expect_reg(REG_STATUS, 32'(1) << STATUS_DEC_IDLE, 32'(1) << STATUS_DEC_IDLE, "quiet decoder");
  endtask

  function data_kind_e any_data();
    int draw = pick(0, 9);
    if (stimulus.has_noise() && draw < 5) return DATA_NOISY;
    if (draw < 7) return DATA_CODEWORD;
    if (draw == 7) return DATA_RANDOM;
    if (draw == 8) return DATA_SATURATED;
    return DATA_ZERO;
  endfunction

  // Cycles for frames of a set, its window and some register traffic
  static function longint cost(dmg_tb_set set, int frames);
    return longint'(frames) * set.L * set.P + longint'(set.W + 4) * set.P + 600;
  endfunction

  // ---------------------------------------------------------------------------
  // Closing checks
  // ---------------------------------------------------------------------------
  task finish();
    dmg_tb_log::check(line.empty(), "frames left unsent at the end of the test");
    dmg_tb_log::check(latency.quiet(), $sformatf("%0d positions still due at the end of the test",
                                                 latency.due.size()));
    dmg_tb_log::note(latency.figures());
    dmg_tb_log::note($sformatf("scoreboard: %0d cycles, %0d output beats, %0d APB accesses compared with the model",
                               scoreboard.cycles, scoreboard.beats, scoreboard.accesses));
    if (codec != null) codec.report();
    if (es != null && dmg_tb_set::es_random) es.check_drawn();
    if (es != null && es_used) dmg_tb_log::note(es.figures());
  endtask
endclass
