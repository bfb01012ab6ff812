// =============================================================================
// dmg_lb_tests.svh : loopback tests selected by +TEST
// =============================================================================

// -----------------------------------------------------------------------------
// Base test
// -----------------------------------------------------------------------------
virtual class dmg_lb_test;
  string     name;
  dmg_lb_env env;

  function new(string name, dmg_lb_env env);
    this.name = name;
    this.env  = env;
  endfunction

  pure virtual task body();

  task run();
    fork
      begin
        fork
          body();
          wait (dmg_tb_log::abort == 1'b1);
        join_any
        disable fork;
      end
    join
  endtask

  // A fitting set of the build's R and W_MAX with a random table, Z and J,
  // P and L kept small for run time. +J, +L and +Q hold every drawn set to
  // that protograph, length and circulant size, and q does so for one draw.
  // +ESRANDOM=1 draws early stopping too, and +PMRANDOM=1 puncturing masks.
  function dmg_cfg draw(int p_most = 40, int l_most = 40, int q = 0);
    dmg_cfg set = new();
    if (q == 0) q = dmg_tb_test::plusarg("Q", 0);
    dmg_lb_build::draw(set, p_most, 16, l_most, q, dmg_tb_test::plusarg("PMRANDOM", 0) != 0);
    set.L = dmg_tb_test::plusarg("L", set.L);
    if (dmg_tb_test::plusarg("ESRANDOM", 0) != 0) set.ES = pick(0, 1);
    if (dmg_tb_test::plusarg("J", 0) != 0) protograph(set, dmg_tb_test::plusarg("J", 0));
    return set;
  endfunction

  // J chosen by the test. A (3,6) set takes the recommended J = 3 table,
  // reduced modulo Z below Z = M, where no table is recommended.
  function void protograph(dmg_cfg set, int J);
    set.J = J;
    if (J != 3) return;
    set.T = int'(RECOMMENDED_J3_T);
    foreach (set.shift[e, j, c]) set.shift[e][j][c] = int'(RECOMMENDED_J3_TABLE[e][j][c]) % set.Z;
  endfunction

  // The other protograph than that of base
  function void other_j(dmg_cfg set, dmg_cfg base);
    protograph(set, base.J == 3 ? 4 : 3);
  endfunction

  // The same W and P with another table, I, T, L and Z. Z is drawn among the
  // sizes that fit P, because a draw with none that fits would never end.
  function dmg_cfg same_grid(dmg_cfg base, int l_most = 40);
    dmg_cfg set;
    int     q_most = base.P / 4 < 4 ? base.P / 4 : 4;
    do set = draw(base.P, l_most, dmg_tb_test::plusarg("Q", pick(1, q_most)));
    while (!(set.P == base.P && set.W == base.W));
    return set;
  endfunction

  // Another W or P, or both
  function dmg_cfg other_grid(dmg_cfg base, int p_most = 40, int l_most = 40);
    dmg_cfg set;
    do set = draw(p_most, l_most);
    while (set.same_grid(base));
    return set;
  endfunction

  function dmg_lb_frame coded(int k);
    if (k >= env.monitor.coded.size()) return null;
    return env.monitor.coded[k];
  endfunction

  task wait_coded(int k);
    while (env.monitor.coded.size() <= k) @(env.tx_ctl.drv_cb);
  endtask

  // The first frame that takes the newest applied encoder set, and the frame before it
  task wait_new_set_frame(int from, output dmg_lb_frame first_new, output dmg_lb_frame last_old);
    first_new = null;
    last_old  = null;
    while (first_new == null) begin
      @(env.tx_ctl.drv_cb);
      for (int k = from; k < env.source.all.size(); k++) begin
        dmg_lb_frame frame = env.source.all[k];
        if (frame.first_accept >= 0 && frame.new_set) begin
          first_new = frame;
          if (k > 0) last_old = env.source.all[k - 1];
          break;
        end
      end
    end
  endtask

  // DEC_ACTIVE of an applied set, I to P in bits 23:0
  static function bit [31:0] active_word(dmg_cfg set);
    return {8'd0, 8'(set.P), 1'(set.ES), 3'(set.J), 1'(set.W >> 4), 3'(set.T), 4'(set.I), 4'(set.W)};
  endfunction

  // Both sides on one set before traffic: the first frame takes it at both ends
  task both(dmg_cfg set);
    env.apply_dec(set);
    env.apply_enc(set);
  endtask
endclass

// -----------------------------------------------------------------------------
// W or P change on a gap-free link
// -----------------------------------------------------------------------------
// APPLY_ENC in the middle of the traffic, APPLY_DEC of the same set once the
// last frame of the old set has reached the far line. The encoder leaves
// G = 19 empty slots, so the far decoder is idle and takes the set.
class dmg_lb_wp_change extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_wp_change", env);
  endfunction

  task body();
    dmg_cfg      sets[$];
    dmg_cfg      start = new();
    dmg_lb_frame first_new;
    dmg_lb_frame last_old;
    int          per_set = 2;

    sets.push_back(start);
    sets.push_back(other_grid(start));
    sets.push_back(other_grid(sets[1]));
    foreach (sets[k]) env.budget += dmg_lb_env::cost(sets[k], per_set, env.delay);

    env.reset_both();
    env.send(per_set * sets.size(), 0);
    for (int k = 1; k < sets.size(); k++) begin
      while (env.source.all.size() < per_set * k ||
             env.source.all[per_set * k - 1].first_accept < 0) @(env.tx_ctl.drv_cb);
      env.apply_enc(sets[k]);
      wait_new_set_frame(per_set * k, first_new, last_old);
      while (last_old.far_sof < 0 || now() <= last_old.far_sof) @(env.tx_ctl.drv_cb);
      env.apply_dec(sets[k]);
    end
    env.wait_quiet();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Random information pauses
// -----------------------------------------------------------------------------
// Gaps between frames from none to longer than the far decoder's drain, so
// that frames meet it idle, draining and busy. Frames may start only on the
// encoder grid, and the far decoder must take every one.
//
// Through a noise case the set is held to Z = M, at which the case files are
// written, and to W = W_MAX with I of 2 or more, the window of the BER study
// at J = 3. A narrow window or a short circulant may decode no frame at
// 2.5 dB, and then no decision is compared with the information sent.
class dmg_lb_pauses extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_pauses", env);
  endfunction

  function dmg_cfg noise_set();
    dmg_cfg set;
    do set = draw(40, 40, dmg_tb_test::plusarg("Q", 4));
    while (set.W != dmg_lb_build::W_MAX || set.I < 2);
    return set;
  endfunction

  task body();
    dmg_cfg set    = env.line.noise == null ? draw() : noise_set();
    int     frames = dmg_tb_test::plusarg("FRAMES", 8);

    if (dmg_tb_test::es_carrier(1) == 0) set.ES = 1;

    env.budget += dmg_lb_env::cost(set, frames, env.delay);
    env.reset_both();
    both(set);
    env.source.pause_percent    = 40;
    env.source.gap_zero_percent = 25;
    env.send(frames, (set.L + set.W + 4) * set.P);
    env.wait_quiet();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// SYNC_SET at the far decoder
// -----------------------------------------------------------------------------
// APPLY_DEC first, while frames of the old set are still on the line, then
// APPLY_ENC in the middle of a coded frame. One change keeps W and P, the
// other changes them. Every frame must be decoded with its own set.
//
// +CUT=1 cuts empty slots from the line before the first frame of the W or P
// change, so that its marked start of frame reaches the far decoder before
// it is idle and is dropped. The old set's frames travel that much longer
// instead. The first start of frame at idle, unmarked, must take the set.
class dmg_lb_sync_set extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_sync_set", env);
  endfunction

  // Frames of a set beyond the first two that keep the coded output busy
  // for a line delay, so that a frame is still being coded when the first
  // frame of the set reaches the far line. A frame takes L slots or more.
  static function int filler(dmg_cfg set, int delay);
    int length = set.L * set.P;
    return (delay + length - 1) / length;
  endfunction

  task body();
    dmg_cfg      sets[$];
    dmg_lb_frame first_new;
    dmg_lb_frame last_old;
    int          per_set = 2;
    int          l_most  = 40;
    int          from;
    bit          cutting = dmg_tb_test::plusarg("CUT", 0) != 0;
    int          extra   = 0;
    int          beyond  = 0;

    sets.push_back(draw(32, l_most));
    sets.push_back(same_grid(sets[0], l_most));
    sets.push_back(other_grid(sets[1], 32, l_most));

    // +J_CHANGE=1 flips J at both changes
    if (dmg_tb_test::plusarg("J_CHANGE", 0) != 0)
      for (int k = 1; k < sets.size(); k++) other_j(sets[k], sets[k - 1]);
    // Frames of the new set that may reach the far line before the decoder
    // is idle again, one more after the frame that takes the set, and room
    // in the line delay for the cut
    if (cutting) begin
      extra  = (ENCODER_GAP + 8) * sets[1].P;
      beyond = ((sets[1].W + 2) * sets[1].P + sets[2].L * sets[2].P - 1) / (sets[2].L * sets[2].P) + 1;
    end
    foreach (sets[k])
      env.budget += dmg_lb_env::cost(sets[k], per_set + 1 + beyond + filler(sets[k], env.delay), env.delay) +
                    env.delay + extra;

    env.reset_both();
    if (cutting) begin
      env.monitor.delay      += extra;
      env.monitor.cut_planned = 1;
    end
    env.far_sync_set(1);
    both(sets[0]);
    env.send(per_set, 2 * sets[0].P);
    wait_new_set_frame(0, first_new, last_old);
    for (int k = 1; k < sets.size(); k++) begin
      from = env.source.all.size();
      env.send(per_set + filler(sets[k - 1], env.delay), 2 * sets[k - 1].P);

      // The far decoder holds one pending set, so the previous one must be taken first
      while (first_new.far_sof < 0 || now() <= first_new.far_sof) @(env.tx_ctl.drv_cb);

      // A quarter into a coded frame
      while (env.monitor.current == null ||
             now() < env.monitor.current.sof_cycle + longint'(env.monitor.current.L() * env.monitor.current.set.P) / 4)
        @(env.tx_ctl.drv_cb);
      env.apply_dec(sets[k]);
      env.apply_enc(sets[k]);
      env.send(per_set + (k == sets.size() - 1 ? beyond : 0), 2 * sets[k].P);
      wait_new_set_frame(from, first_new, last_old);
    end
    env.wait_quiet();
    if (cutting) check_cut(sets[2]);
    env.finish(1, env.monitor.far_drops);
  endtask

  // The marked frame dropped, and the first frame after the drops taken
  // unmarked with the set, then decoded on its grid like every later frame
  task check_cut(dmg_cfg set);
    dmg_lb_frame taker;
    int          dropped_marked = 0;

    foreach (env.monitor.coded[k]) begin
      dmg_lb_frame frame = env.monitor.coded[k];
      if (frame.far_dropped && frame.new_set) dropped_marked++;
      if (taker == null && k > 0 && env.monitor.coded[k - 1].far_dropped && !frame.far_dropped) taker = frame;
    end
    dmg_tb_log::check(dropped_marked == 1 && taker != null && !taker.new_set,
                      $sformatf("stimulus: %0d marked frames dropped and %s after the drops, one and an unmarked frame planned",
                                dropped_marked, taker == null ? "no frame" : taker.describe()));
    dmg_tb_log::check(env.far.frames_taken == env.monitor.coded.size() - env.monitor.far_drops,
                      $sformatf("far decoder took %0d frames, %0d coded and %0d dropped", env.far.frames_taken,
                                env.monitor.coded.size(), env.monitor.far_drops));
    env.far_expect(REG_DEC_ACTIVE, active_word(set), 32'h00FF_FFFF, "set taken after the drop");
    env.far_expect(REG_STATUS, '0, 32'(1) << STATUS_DEC_PENDING | 32'(1) << STATUS_DEC_WAIT,
                   "no set pending and no wait after the take");
  endtask
endclass

// -----------------------------------------------------------------------------
// Transmitter reset under traffic
// -----------------------------------------------------------------------------
// The far decoder is in the middle of a frame when the transmitter is reset.
// The frame on the line is cut off, and no frame is lost from the first one
// the encoder starts after reset.
class dmg_lb_tx_reset extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_tx_reset", env);
  endfunction

  task body();
    dmg_cfg      set = new();
    dmg_cfg      reset_set = new();
    dmg_lb_frame frame;

    if (dmg_tb_test::plusarg("J", 0) != 0) protograph(set, dmg_tb_test::plusarg("J", 0));

    // +Q runs the reset set's grid at another circulant size
    if (dmg_tb_test::plusarg("Q", 0) != 0) begin
      set.Z = dmg_tb_test::plusarg("Q", 0) * M / 4;
      foreach (set.shift[e, j, c]) set.shift[e][j][c] %= set.Z;
    end

    // +PMRANDOM=1 runs it with masks, which the reset clears on the transmitter
    if (dmg_tb_test::plusarg("PMRANDOM", 0) != 0) dmg_lb_build::draw_masks(set);
    env.budget += dmg_lb_env::cost(set, 6, env.delay);
    env.reset_both();
    if (!set.equals(reset_set)) both(set);
    env.send(3, set.P);
    wait_coded(1);
    frame = coded(1);
    env.wait_cycle(max_long(frame.far_sof, now()) + pick(1, set.L * set.P / 3));

    // Another set is restored before the source sends its next first beat
    // (Codec Specification 8.4), because the encoder leaves reset on the
    // reset set while the far decoder keeps the one it has.
    if (!set.equals(reset_set)) env.source.hold = 1;
    env.reset_tx(pick(1, 6));
    if (set.punctured()) begin
      env.tx_expect(REG_CFG_PM, 0, '1, "CFG_PM after the transmitter reset");
      env.tx_expect(REG_ENC_ACTIVE_PM, 0, '1, "ENC_ACTIVE_PM after the transmitter reset");
      env.far_expect(REG_DEC_ACTIVE_PM, pm_word(set), '1, "far DEC_ACTIVE_PM after the transmitter reset");
    end
    if (!set.equals(reset_set)) begin
      env.apply_enc(set);
      env.cycles(2);
      env.source.hold = 0;
    end
    env.send(3, set.P);
    env.wait_quiet();
    env.check_encoder_counts();
    env.finish(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Each side's reset alone, with an access in the first cycle after it
// -----------------------------------------------------------------------------
// The far reset ends so that its first cycle carries a line start of frame,
// and that frame must be decoded. A write in the last cycles of each reset
// must have no effect.
class dmg_lb_resets extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_resets", env);
  endfunction

  task body();
    dmg_cfg      set = new();
    dmg_lb_frame frame;
    longint      release_at;
    int          length;

    env.budget += dmg_lb_env::cost(set, 8, env.delay);
    env.reset_both();
    env.send(4, 0);

    // Far decoder alone
    wait_coded(2);
    frame      = coded(2);
    length     = pick(3, 5);
    release_at = frame.far_sof;
    if (release_at - length - 2 <= now())
      dmg_tb_log::fail($sformatf("line delay %0d leaves no room for the far reset", env.delay));
    fork
      env.reset_far(length, release_at);
      begin
        env.far_write(REG_CFG_P, 32'd40, release_at - 2);
        env.far_expect(REG_ID, ID_EXPECTED, '1, "access set up in the first cycle after the far reset",
                       release_at + 1);
      end
    join
    dmg_tb_log::check(env.far_release == release_at,
                      $sformatf("far reset released in cycle %0d, planned %0d", env.far_release, release_at));
    env.far_expect(REG_CFG_P, 32'(set.P), '1, "write in the far reset");

    // Transmitter alone, mid-frame, with frames still to send
    env.send(3, 0);
    wait_coded(3);
    frame = coded(3);
    env.wait_cycle(frame.sof_cycle + pick(1, set.L * set.P / 2));
    length     = pick(3, 5);
    release_at = now() + length + 2;
    fork
      env.reset_tx(length, release_at);
      begin
        env.tx_write(REG_CFG_W, 32'(set.W == 5 ? 4 : 5), release_at - 2);
        env.tx_expect(REG_ID, ID_EXPECTED, '1, "access set up in the first cycle after the transmitter reset",
                      release_at + 1);
      end
    join
    @(env.tx_ctl.drv_cb);
    @(env.tx_ctl.drv_cb);
    frame = env.source.accepted.size() > 0 ? env.source.accepted[0] : null;
    dmg_tb_log::check(env.source.release_cycle == release_at && frame != null && frame.first_accept == release_at,
                      "the information beat of the first cycle after the transmitter reset was not accepted");
    env.tx_expect(REG_CFG_W, 32'(set.W), '1, "write in the transmitter reset");
    env.wait_quiet();
    env.finish(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Late information beats and TLAST errors
// -----------------------------------------------------------------------------
// Long pauses make beats miss their cutoff, and frames end with TLAST on
// time, early or missing in turn. Each frame is still a codeword of the
// information as coded, and the far decoder must decode every one with its
// own set.
class dmg_lb_info_errors extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_info_errors", env);
  endfunction

  task body();
    dmg_cfg set    = draw();
    int     frames = dmg_tb_test::plusarg("FRAMES", 9);
    int     early  = 0;
    int     missing = 0;

    env.budget += 2 * dmg_lb_env::cost(set, frames, env.delay);
    env.reset_both();
    both(set);
    // Late pauses per position as at Z = M, where a position has 4 beats
    env.source.pause_percent = 30;
    env.source.late_percent  = 20 / set.Q();
    for (int k = 0; k < frames; k++)
      env.source.last_plans.push_back(k % 3 == 0 ? dmg_lb_source::LAST_ON_TIME :
                                      k % 3 == 1 ? dmg_lb_source::LAST_EARLY : dmg_lb_source::LAST_MISSING);
    env.send(frames, 4 * set.P);
    env.wait_quiet();

    foreach (env.source.all[k]) begin
      early   += env.source.all[k].last_index >= 0;
      missing += env.source.all[k].missing_last;
    end
    dmg_tb_log::check(env.monitor.late_beats > 0 && early > 0 && missing > 0,
                      $sformatf("stimulus: %0d late beats, %0d early and %0d missing TLAST, none may be 0",
                                env.monitor.late_beats, early, missing));
    env.check_encoder_counts();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// ENC_EN cleared and set again in mid-traffic
// -----------------------------------------------------------------------------
// Once in the middle of a coded frame for one to two frame lengths, and once
// for a few cycles. No first beat may be accepted while ENC_EN is 0, and
// frames already accepted are sent in full.
class dmg_lb_enc_enable extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_enc_enable", env);
  endfunction

  task body();
    dmg_cfg set    = draw();
    int     frames = dmg_tb_test::plusarg("FRAMES", 8);
    int     taken;

    env.budget += dmg_lb_env::cost(set, frames + 5, env.delay);
    env.reset_both();
    both(set);
    env.send(frames, set.P);

    wait_coded(1);
    env.wait_cycle(coded(1).sof_cycle + pick(1, set.L * set.P - 1));
    env.tx_enc_enable(0);
    taken = env.source.accepted.size() + env.monitor.coded.size();
    env.cycles(pick(set.L * set.P, 2 * set.L * set.P));
    dmg_tb_log::check(env.source.accepted.size() + env.monitor.coded.size() == taken,
                      "a frame was accepted while ENC_EN was 0");
    env.tx_enc_enable(1);

    wait_coded(frames / 2 + 1);
    env.tx_enc_enable(0);
    env.cycles(pick(0, 4));
    env.tx_enc_enable(1);

    // A CTRL write in the cycle of a first beat, and one cycle before it
    for (int early = 0; early < 2; early++) begin
      dmg_lb_frame frame;
      longint      first;
      while (!(env.source.done() && env.monitor.quiet())) @(env.tx_ctl.drv_cb);
      first                     = now() + 8;
      env.source.first_beat_at  = first;
      env.send(1, 0);
      env.tx_enc_enable(0, first - early);
      frame = env.source.all[env.source.all.size() - 1];
      env.wait_cycle(first + 2);
      if (early == 0)
        dmg_tb_log::check(frame.first_accept == first,
                          $sformatf("first beat of cycle %0d not accepted with ENC_EN written 0 in that cycle", first));
      else
        dmg_tb_log::check(frame.first_accept < 0,
                          $sformatf("first beat of cycle %0d accepted with ENC_EN written 0 one cycle before", first));
      env.cycles(pick(1, 20));
      env.tx_enc_enable(1);
    end

    env.wait_quiet();
    dmg_tb_log::check(env.source.held_cycles > 0, "no first beat waited while ENC_EN was 0");
    dmg_tb_log::note($sformatf("a first beat waited %0d cycles on ENC_EN", env.source.held_cycles));
    env.check_encoder_counts();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Protograph changes on a gap-free link
// -----------------------------------------------------------------------------
// J flips at every change: J = 4, 3 and 4 on one grid, then J = 3 with
// another W or P, then J = 4 on that grid again. APPLY_ENC comes in
// mid-traffic and APPLY_DEC of the same set once the last frame of the old
// set has reached the far line. A change of J alone needs no idle decoder,
// so the first frame of such a set must follow the last frame of the old
// set in the next slot, and no frame may be dropped.
class dmg_lb_j_change extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_j_change", env);
  endfunction

  task body();
    dmg_cfg      sets[$];
    dmg_lb_frame first_new;
    dmg_lb_frame last_old;
    int          per_set = 2;
    int          l_least = 24;
    int          joined  = 0;
    int          alone   = 0;

    sets.push_back(draw());
    protograph(sets[0], 4);
    sets.push_back(same_grid(sets[0]));
    sets.push_back(same_grid(sets[1]));
    sets.push_back(other_grid(sets[2]));
    sets.push_back(same_grid(sets[3]));
    foreach (sets[k]) begin
      if (sets[k].L < l_least) sets[k].L = l_least;
      if (k > 0) other_j(sets[k], sets[k - 1]);
      env.budget += dmg_lb_env::cost(sets[k], per_set + 1, env.delay);
    end

    env.reset_both();
    both(sets[0]);
    env.send(per_set * sets.size(), 0);
    for (int k = 1; k < sets.size(); k++) begin
      while (env.source.all.size() < per_set * k ||
             env.source.all[per_set * k - 1].first_accept < 0) @(env.tx_ctl.drv_cb);
      env.apply_enc(sets[k]);
      wait_new_set_frame(per_set * k, first_new, last_old);
      while (last_old.far_sof < 0 || now() <= last_old.far_sof) @(env.tx_ctl.drv_cb);
      env.apply_dec(sets[k]);
      if (first_new.far_sof >= 0)
        dmg_tb_log::check(env.far_apb.last_access < first_new.far_sof,
                          $sformatf("stimulus: APPLY_DEC of %s ended in cycle %0d, after its first frame reached the far line",
                                    sets[k].describe(), env.far_apb.last_access));

      // A change of J alone starts the new set in the slot after the old one
      while (!first_new.started) @(env.tx_ctl.drv_cb);
      if (sets[k].same_grid(sets[k - 1])) begin
        alone++;
        if (first_new.start_slot == last_old.start_slot + last_old.L()) joined++;
        else
          dmg_tb_log::fail($sformatf("%s starts in encoder slot %0d, %s ended in slot %0d",
                                     first_new.describe(), first_new.start_slot, last_old.describe(),
                                     last_old.start_slot + last_old.L() - 1));
      end
    end
    env.wait_quiet();
    dmg_tb_log::note($sformatf("%0d changes of J alone, %0d of them back to back", alone, joined));
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Set sequences on a gap-free link
// -----------------------------------------------------------------------------
// Both shadow sets are written ahead, APPLY_ENC follows the first beat of the
// last frame of the old set, and APPLY_DEC follows that frame's start of
// frame on the far line. A change that keeps W and P needs no idle decoder,
// so its first frame must follow the last frame of the old set in the next
// slot.
virtual class dmg_lb_sequence_test extends dmg_lb_test;
  int joined;
  int alone;

  function new(string name, dmg_lb_env env);
    super.new(name, env);
  endfunction

  task run_sets(dmg_cfg sets[$], int per_set);
    dmg_lb_frame first_new;
    dmg_lb_frame last_old;

    foreach (sets[k]) begin
      dmg_tb_log::check(dmg_lb_build::code(sets[k]) == CODE_OK,
                        $sformatf("stimulus: %s is refused with code %0d", sets[k].describe(),
                                  dmg_lb_build::code(sets[k])));
      env.budget += dmg_lb_env::cost(sets[k], per_set + 1, env.delay);
    end
    env.reset_both();
    both(sets[0]);
    env.send(per_set, 0);
    if (sets.size() > 1) shadow_both(sets[1]);
    for (int k = 1; k < sets.size(); k++) begin
      while (env.source.all.size() < per_set * k ||
             env.source.all[per_set * k - 1].first_accept < 0) @(env.tx_ctl.drv_cb);
      env.tx_write(REG_COMMAND, 32'h2);
      env.tx_sets.record(sets[k], env.tx_apb.last_access);
      dmg_tb_log::note($sformatf("APPLY_ENC %s in cycle %0d", sets[k].describe(), env.tx_apb.last_access));
      env.send(per_set, 0);
      wait_new_set_frame(per_set * k, first_new, last_old);
      while (last_old.far_sof < 0 || now() <= last_old.far_sof) @(env.tx_ctl.drv_cb);
      env.far_write(REG_COMMAND, 32'h1);
      dmg_tb_log::note($sformatf("APPLY_DEC %s in cycle %0d", sets[k].describe(), env.far_apb.last_access));
      if (first_new.far_sof >= 0)
        dmg_tb_log::check(env.far_apb.last_access <= first_new.far_sof,
                          $sformatf("stimulus: APPLY_DEC of %s ended in cycle %0d, after its first frame reached the far line",
                                    sets[k].describe(), env.far_apb.last_access));

      while (!first_new.started) @(env.tx_ctl.drv_cb);
      if (sets[k].same_grid(sets[k - 1])) begin
        alone++;
        if (first_new.start_slot == last_old.start_slot + last_old.L()) joined++;
        else
          dmg_tb_log::fail($sformatf("%s starts in encoder slot %0d, %s ended in slot %0d",
                                     first_new.describe(), first_new.start_slot, last_old.describe(),
                                     last_old.start_slot + last_old.L() - 1));
      end
      if (k + 1 < sets.size()) shadow_both(sets[k + 1]);
    end
    env.wait_quiet();
    dmg_tb_log::note($sformatf("%0d changes that keep W and P, %0d of them back to back", alone, joined));
  endtask

  // Both shadow sets at once, each on its own bus
  task shadow_both(dmg_cfg set);
    fork
      env.shadow(1, set);
      env.shadow(0, set);
    join
  endtask

  // A set of Q quarters with the fitting W and I of base and a new table, T, J
  // and L, and with +ESRANDOM=1 a new ES
  function dmg_cfg other_z(dmg_cfg base, int q, int l_most = 32);
    dmg_cfg set = base.copy();
    set.Z = q * M / 4;
    set.L = pick(16, l_most);
    set.L = dmg_tb_test::plusarg("L", set.L);
    set.T = pick(1, T_MAX);
    protograph(set, dmg_tb_test::plusarg("J", pick(3, 4)));
    if (set.J == 4 || set.Z != M) foreach (set.shift[e, j, c]) set.shift[e][j][c] = pick(0, set.Z - 1);
    if (dmg_tb_test::plusarg("ESRANDOM", 0) != 0) set.ES = pick(0, 1);
    foreach (set.PM[k]) set.PM[k] = 0;
    if (dmg_tb_test::plusarg("PMRANDOM", 0) != 0 && pick(0, 3) != 0) dmg_lb_build::draw_masks(set);
    while (!dmg_lb_build::fits(set)) dmg_lb_build::draw_masks(set);
    return set;
  endfunction

  // Smallest P that fits W, I and Q
  static function int least_p(dmg_cfg set);
    return dmg_lb_build::least_p(set);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Every circulant size at P = 16 and at its smallest P
// -----------------------------------------------------------------------------
// Two sets for each Q = 1 to 4 in a random order: one at P = 16 and one at
// the smallest P that fits its W, I and Q, that is max(8, 4Q) or the fit
// rules. Frames of each set are checked against the model, the H check and
// the information sent.
class dmg_lb_z_sweep extends dmg_lb_sequence_test;
  function new(dmg_lb_env env);
    super.new("lb_z_sweep", env);
  endfunction

  task body();
    dmg_cfg sets[$];
    int     per_set = dmg_tb_test::plusarg("FRAMES", 2);

    for (int q = 1; q <= 4; q++) begin
      dmg_cfg set;
      do set = draw(16, 24, q);
      while (set.P != 16);
      sets.push_back(set);
      // An odd Q takes I = 1, so that P = max(8, 4Q) is met at least twice
      set = draw(24, 24, q);
      if (q % 2 == 1) set.I = 1;
      set.P = least_p(set);
      sets.push_back(set);
    end
    sets.shuffle();
    foreach (sets[k]) dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
    run_sets(sets, per_set);
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Frames of different Z back to back
// -----------------------------------------------------------------------------
// One W and P that fits Q = 4, and a new Z at every change, so that the far
// window holds row blocks of two sizes. Every change must start in the slot
// after the old set's last position, and no frame may be dropped.
class dmg_lb_z_back_to_back extends dmg_lb_sequence_test;
  function new(dmg_lb_env env);
    super.new("lb_z_back_to_back", env);
  endfunction

  task body();
    dmg_cfg sets[$];
    dmg_cfg base;
    int     changes = dmg_tb_test::plusarg("CHANGES", 7);
    int     per_set = dmg_tb_test::plusarg("FRAMES", 1);
    int     q = 4;
    int     carrier;

    base = draw(24, 24, 4);
    sets.push_back(other_z(base, 4));
    for (int k = 0; k < changes; k++) begin
      int next;
      do next = pick(1, 4);
      while (next == q);
      q = next;
      sets.push_back(other_z(base, q));
    end

    // Every set is applied and decodes its frames, so any can carry ES = 1
    carrier = dmg_tb_test::es_carrier(sets.size());
    if (carrier >= 0) sets[carrier].ES = 1;
    run_sets(sets, per_set);
    dmg_tb_log::check(joined == changes,
                      $sformatf("%0d of %0d changes of Z alone were back to back", joined, changes));
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Information beats at the encoder cutoff
// -----------------------------------------------------------------------------
// Random pauses, and the last beat of some positions held back until one
// cycle before, at or one cycle after its cutoff, cycle P - 2 of the slot two
// before its own. A beat at the cutoff is coded and one a cycle later is
// late. The coded frames, CNT_ENC_LATE and the far decisions follow from the
// accept cycles.
class dmg_lb_cutoff extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_cutoff", env);
  endfunction

  task body();
    dmg_cfg set    = draw(32, 32);
    int     frames = dmg_tb_test::plusarg("FRAMES", 6);

    env.budget += 2 * dmg_lb_env::cost(set, frames, env.delay);
    env.reset_both();
    both(set);
    env.source.pause_percent  = 40;
    env.source.cutoff_percent = 30;
    env.send(frames, 2 * set.P);
    env.wait_quiet();

    dmg_tb_log::note($sformatf({"%0d positions held for their cutoff (%0d more given up, their beat already ",
                                "waiting), %0d last beats one cycle before, %0d at and %0d one cycle after it"},
                               env.source.aims - env.source.aims_dropped, env.source.aims_dropped,
                               env.source.near_cutoff[0], env.source.near_cutoff[1], env.source.near_cutoff[2]));
    dmg_tb_log::check(env.source.near_cutoff[1] > 0 && env.source.near_cutoff[2] > 0,
                      "stimulus: no beat was accepted at its cutoff or one cycle after it");
    env.check_encoder_counts();
    env.finish();
  endtask
endclass
