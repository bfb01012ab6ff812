// =============================================================================
// dmg_lb_env.svh : loopback environment, resets, registers and closing checks
// =============================================================================

class dmg_lb_env;
  virtual dmg_ctl_if                tx_ctl;
  virtual dmg_ctl_if                far_ctl;
  virtual dmg_apb_if                tx_apb_if;
  virtual dmg_apb_if                far_apb_if;

  dmg_tb_apb_driver                 tx_apb;
  dmg_tb_apb_driver                 far_apb;
  dmg_lb_sets                       tx_sets;
  dmg_lb_source                     source;
  dmg_lb_monitor                    monitor;
  dmg_lb_line                       line;
  dmg_lb_far_check                  far;
  dmg_lb_model_check                far_model;
  dmg_lb_model_check                tx_model;
  dmg_tb_stimulus                   stimulus;

  longint                           budget = 200_000;
  longint                           tx_release = -1;
  longint                           far_release = -1;
  int                               delay;
  bit                               replay;

  // CFG_ES as last written on each side, written only when it changes, so
  // that lines without early stopping make the accesses of release 1.3
  int                               tx_es;
  int                               far_es;

  // CFG_PM as last written on each side, likewise
  bit [31:0]                        tx_pm;
  bit [31:0]                        far_pm;

  function new(bit far_a, virtual dmg_ctl_if tx_ctl, virtual dmg_ctl_if far_ctl,
               virtual dmg_apb_if tx_apb_if, virtual dmg_apb_if far_apb_if,
               virtual dmg_info_if #(INFO_LANES) info_if, virtual dmg_coded_if #(LANES) coded_if,
               virtual dmg_line_if #(LANES) tx_line_if, virtual dmg_out_if #(SOFT_WIDTH) tx_soft_if,
               virtual dmg_out_if #(HARD_LANES) tx_hard_if, virtual dmg_line_if #(LANES) line_if,
               virtual dmg_out_if #(SOFT_WIDTH) soft_if, virtual dmg_out_if #(HARD_LANES) hard_if,
               virtual dmg_info_if #(INFO_LANES) far_info_if, virtual dmg_coded_if #(LANES) far_coded_if);
    this.tx_ctl     = tx_ctl;
    this.far_ctl    = far_ctl;
    this.tx_apb_if  = tx_apb_if;
    this.far_apb_if = far_apb_if;
    tx_apb          = new(tx_apb_if);
    far_apb         = new(far_apb_if);
    tx_sets         = new();
    stimulus        = new();
    source          = new(info_if, tx_ctl, tx_sets);
    monitor         = new(coded_if, tx_ctl, source);
    line            = new(coded_if, line_if, tx_ctl, monitor);
    tx_model        = new("transmitter", 1'b1, tx_ctl, tx_line_if, tx_apb_if, tx_soft_if, tx_hard_if, info_if,
                          coded_if);
    far_model       = new(far_a ? "far decoder A" : "far decoder B", far_a, far_ctl, line_if, far_apb_if, soft_if,
                          hard_if, far_info_if, far_coded_if);
    far             = new(far_a, soft_if, hard_if, far_ctl, far_model.model);
    monitor.far     = far;
  endfunction

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  // Delay from +DELAY, drawn from 20 to 300 cycles without it
  function void configure_line();
    string out;
    delay = dmg_tb_test::plusarg("DELAY", pick(20, 300));
    if (delay < 1) begin
      dmg_tb_log::fail($sformatf("line delay %0d is below one cycle", delay));
      delay = 1;
    end
    monitor.delay = delay;
    if ($value$plusargs("OUT=%s", out)) monitor.out_dir = out;
    else dmg_tb_log::fail("no +OUT folder for the coded frames");
    if (stimulus.cases.size() > 0) begin
      line.noise       = stimulus.cases[0];
      source.magnitude = 0;
    end
    if (dmg_tb_test::plusarg("INFO_ERRORS", 0) != 0) begin
      source.late_percent = 3;
      source.random_last  = 1;
      dmg_tb_log::note("information source with late beats and TLAST errors");
    end
    dmg_tb_log::note($sformatf("line delay %0d cycles, %s", delay,
                               line.noise == null ? "constant magnitude per frame" : line.noise.describe()));
  endfunction

  // Both tops leave reset once, so that draws can follow their CAPABILITY
  task start();
    fork
      source.run();
      line.run();
      far.run();
      far_model.run();
      tx_model.run();
      watchdog();
    join_none
    reset_both();
    read_capability();
  endtask

  // ---------------------------------------------------------------------------
  // Capability
  // ---------------------------------------------------------------------------
  // R, W_MAX and M of both tops against the build, R and W_MAX then taken
  // from the far decoder for every draw
  task read_capability();
    bit [31:0] expected = {16'(M), 3'b000, 5'(8 * BUILD_R), 4'b0000, 4'(BUILD_R)};
    bit [31:0] data;
    bit        error;
    tx_expect(CAPABILITY_ADDR, expected, '1, "CAPABILITY of the build");
    far_apb.read(CAPABILITY_ADDR, data, error);
    dmg_tb_log::check(!error && data == expected,
                      $sformatf("far CAPABILITY 0x%08h PSLVERR %0b, the build gives 0x%08h", data, error,
                                expected));
    if (error || data[3:0] == 0 || data[12:8] < 4) begin
      dmg_tb_log::fail("far CAPABILITY gives no usable R and W_MAX, the build's values are kept");
      return;
    end
    dmg_lb_build::R     = int'(data[3:0]);
    dmg_lb_build::W_MAX = int'(data[12:8]);
    dmg_tb_log::note($sformatf("CAPABILITY: R = %0d, W_MAX = %0d, M = %0d", dmg_lb_build::R, dmg_lb_build::W_MAX,
                               data[31:16]));
  endtask

  task watchdog();
    forever begin
      @(negedge tx_ctl.clk);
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
    repeat (count) @(tx_ctl.drv_cb);
  endtask

  task wait_cycle(longint cycle);
    while (now() < cycle) @(tx_ctl.drv_cb);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // rst_n is low from the edge that starts cycle r to the edge that starts
  // the release cycle, the first cycle after reset. With release_at the
  // release cycle is that cycle.
  task reset_tx(int count = 3, longint release_at = -1);
    if (release_at >= 0) wait_cycle(release_at - count);
    else @(tx_ctl.drv_cb);
    tx_ctl.rst_n <= 1'b0;
    tx_es = 0;
    tx_pm = '0;
    repeat (count) @(tx_ctl.drv_cb);
    tx_ctl.rst_n <= 1'b1;
    tx_release = now();
    dmg_tb_log::note($sformatf("transmitter reset released, cycle %0d is the first after it", tx_release));
  endtask

  task reset_far(int count = 3, longint release_at = -1);
    if (release_at >= 0) wait_cycle(release_at - count);
    else @(far_ctl.drv_cb);
    far_ctl.rst_n <= 1'b0;
    far_es = 0;
    far_pm = '0;
    repeat (count) @(far_ctl.drv_cb);
    far_ctl.rst_n <= 1'b1;
    far_release = now();
    dmg_tb_log::note($sformatf("far decoder reset released, cycle %0d is the first after it", far_release));
  endtask

  task reset_both(int count = 3);
    @(tx_ctl.drv_cb);
    tx_ctl.rst_n  <= 1'b0;
    far_ctl.rst_n <= 1'b0;
    tx_es  = 0;
    far_es = 0;
    tx_pm  = '0;
    far_pm = '0;
    repeat (count) @(tx_ctl.drv_cb);
    tx_ctl.rst_n  <= 1'b1;
    far_ctl.rst_n <= 1'b1;
    tx_release  = now();
    far_release = now();
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task tx_write(bit [11:0] addr, bit [31:0] data, longint access_at = -1);
    bit error;
    tx_apb.write(addr, data, 4'hF, error, access_at);
    dmg_tb_log::check(!error, $sformatf("transmitter write 0x%03h: PSLVERR", addr));
  endtask

  task far_write(bit [11:0] addr, bit [31:0] data, longint access_at = -1);
    bit error;
    far_apb.write(addr, data, 4'hF, error, access_at);
    dmg_tb_log::check(!error, $sformatf("far write 0x%03h: PSLVERR", addr));
  endtask

  task tx_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what, longint access_at = -1);
    bit [31:0] data;
    bit        error;
    tx_apb.read(addr, data, error, access_at);
    dmg_tb_log::check(!error && (data & mask) == (expected & mask),
                      $sformatf("%s: transmitter read 0x%03h gives 0x%08h PSLVERR %0b, expected 0x%08h under 0x%08h",
                                what, addr, data, error, expected, mask));
  endtask

  task far_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what, longint access_at = -1);
    bit [31:0] data;
    bit        error;
    far_apb.read(addr, data, error, access_at);
    dmg_tb_log::check(!error && (data & mask) == (expected & mask),
                      $sformatf("%s: far read 0x%03h gives 0x%08h PSLVERR %0b, expected 0x%08h under 0x%08h",
                                what, addr, data, error, expected, mask));
  endtask

  task shadow(bit tx, dmg_cfg set);
    bit [11:0] addr[7] = '{REG_CFG_W, REG_CFG_I, REG_CFG_P, REG_CFG_L, REG_CFG_T, REG_CFG_J, REG_CFG_Z};
    int        value[7] = '{set.W, set.I, set.P, set.L, set.T, set.J, set.Z};
    for (int k = 0; k < 7; k++)
      if (tx) tx_write(addr[k], 32'(value[k]));
      else far_write(addr[k], 32'(value[k]));
    if (tx && set.ES != tx_es) tx_write(REG_CFG_ES, 32'(set.ES));
    if (!tx && set.ES != far_es) far_write(REG_CFG_ES, 32'(set.ES));
    if (tx) tx_es = set.ES;
    else far_es = set.ES;
    if (tx && pm_word(set) != tx_pm) tx_write(REG_CFG_PM, pm_word(set));
    if (!tx && pm_word(set) != far_pm) far_write(REG_CFG_PM, pm_word(set));
    if (tx) tx_pm = pm_word(set);
    else far_pm = pm_word(set);
    for (int n = 0; n < TABLE_ENTRIES; n++)
      if (tx) tx_write(REG_TABLE + 12'(4 * n), 32'(set.entry(n)));
      else far_write(REG_TABLE + 12'(4 * n), 32'(set.entry(n)));
  endtask

  // Shadow set and APPLY_ENC, recorded with the cycle of its access
  task apply_enc(dmg_cfg set);
    shadow(1, set);
    tx_write(REG_COMMAND, 32'h2);
    tx_sets.record(set, tx_apb.last_access);
    dmg_tb_log::note($sformatf("APPLY_ENC %s in cycle %0d", set.describe(), tx_apb.last_access));
  endtask

  task apply_dec(dmg_cfg set);
    shadow(0, set);
    far_write(REG_COMMAND, 32'h1);
    dmg_tb_log::note($sformatf("APPLY_DEC %s in cycle %0d", set.describe(), far_apb.last_access));
  endtask

  task far_sync_set(bit on);
    far_write(REG_CTRL, on ? 32'h7 : 32'h3);
  endtask

  // DEC_EN stays set and SYNC_SET clear on the transmitter
  task tx_enc_enable(bit on, longint access_at = -1);
    tx_write(REG_CTRL, on ? 32'h3 : 32'h1, access_at);
    source.ctrl_written(on, tx_apb.last_access);
    dmg_tb_log::note($sformatf("transmitter ENC_EN %0b in cycle %0d", on, tx_apb.last_access));
  endtask

  // Encoder counters and IRQ_STATUS.ENC_ERR against the bench's own count,
  // valid when no transmitter reset came after the first frame
  task check_encoder_counts();
    bit [31:0] data;
    bit        error;
    tx_apb.read(REG_CNT_ENC_LATE, data, error);
    dmg_tb_log::check(!error && data == 32'(monitor.late_beats),
                      $sformatf("transmitter CNT_ENC_LATE is %0d, %0d beats missed their cutoff", data,
                                monitor.late_beats));
    tx_apb.read(REG_CNT_ENC_LAST, data, error);
    dmg_tb_log::check(!error && data == 32'(source.last_errors),
                      $sformatf("transmitter CNT_ENC_LAST is %0d, %0d TLAST errors were sent", data,
                                source.last_errors));
    tx_apb.read(REG_IRQ_STATUS, data, error);
    dmg_tb_log::check(!error && data[EVENT_ENC_ERR] == (monitor.late_beats + source.last_errors > 0),
                      $sformatf("transmitter IRQ_STATUS 0x%08h, ENC_ERR expected %0b", data,
                                monitor.late_beats + source.last_errors > 0));
    dmg_tb_log::note($sformatf("encoder: %0d late beats, %0d TLAST errors, %0d excess beats dropped",
                               monitor.late_beats, source.last_errors, source.excess_beats));
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  task send(int frames, int gap_max);
    source.gap_max = gap_max;
    source.to_send += frames;
  endtask

  // Frames sent and coded, and every due beat of the far output checked
  task wait_quiet();
    while (!(source.done() && monitor.quiet() && line.quiet() && far.quiet())) @(tx_ctl.drv_cb);
    while (far_model.idle_run <= dmg_model::LONGEST_DELAY) @(tx_ctl.drv_cb);
  endtask

  // A cycle budget for frames of a set, with the empty slots after reset
  static function longint cost(dmg_cfg set, int frames, int delay);
    return longint'(frames) * (set.L * set.P + (ENCODER_GAP + 1) * set.P + 3 * set.L * set.P) +
           longint'(RESET_SLOTS) * RESET_PERIOD + delay + longint'(set.W + 4) * set.P + 5000;
  endfunction

  // ---------------------------------------------------------------------------
  // Closing checks
  // ---------------------------------------------------------------------------
  // A replayed line has no coded frames of its own, and drops is the number
  // of reconfiguration drops that the test expects
  task finish(bit cadence_free = 1, int drops = 0);
    bit [31:0] data;
    bit        error;
    int        incomplete = 0;

    foreach (monitor.coded[k]) if (!monitor.coded[k].complete && !monitor.coded[k].truncated) incomplete++;
    dmg_tb_log::check(incomplete == 0, $sformatf("%0d coded frames never ended", incomplete));
    if (!replay) dmg_tb_log::check(monitor.dumped > 0, "no coded frame was dumped for the H check");

    // Reconfiguration drops, none unless the test plans one
    far_apb.read(REG_CNT_RECON_DROP, data, error);
    dmg_tb_log::check(!error && data == 32'(drops),
                      $sformatf("far CNT_RECON_DROP is %0d, %0d expected", data, drops));
    if (cadence_free) begin
      far_apb.read(REG_CNT_CADENCE, data, error);
      dmg_tb_log::check(data == 0, $sformatf("far CNT_CADENCE is %0d on a whole line", data));
    end

    // Skips, compared with the far model like every other read. A run that
    // draws ES must have drawn a set that skips.
    if (dmg_tb_test::plusarg("ESRANDOM", 0) != 0) begin
      far_apb.read(REG_CNT_SKIP, data, error);
      dmg_tb_log::note($sformatf("far CNT_SKIP %0d, %0d row blocks skipped in the far model", data,
                                 dmg_tb_es_model::skipped(far_model.model)));
      dmg_tb_log::check(dmg_tb_es_model::skipped(far_model.model) > 0,
                        "early stopping drawn, but no issue was skipped in the far model");
    end

    dmg_tb_log::note($sformatf("coded: %0d frames, %0d beats, %0d dumped, %0d cut off by a reset",
                               monitor.coded.size(), monitor.beats, monitor.dumped, monitor.truncated));
    dmg_tb_log::note(far.figures());
    dmg_tb_log::note(far.frame_figures());
    dmg_tb_log::check(far.frames_compared > 0, "no frame was compared bit for bit with the information sent");
    if (line.noise != null) begin
      int least = dmg_tb_test::plusarg("COMPARED", 1);
      dmg_tb_log::check(far.noise_compared >= least,
                        $sformatf("%0d frames through the noise case compared bit for bit, at least %0d expected",
                                  far.noise_compared, least));
    end
    dmg_tb_log::note(tx_model.figures());
    dmg_tb_log::note(far_model.figures());
  endtask
endclass
