// =============================================================================
// dmg_tb_tests_codec.svh : variant A tests of the encoder and its loopback
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_codec_test extends dmg_tb_test;
  localparam int STATUS_ENC_CODE = 4;

  dmg_tb_codec codec;

  function new(string name, dmg_tb_env env);
    super.new(name, env);
    codec = env.codec;
  endfunction

  // Fails at once on a variant B build, which has no encoder
  function bit variant_a_build();
    if (codec == null) dmg_tb_log::fail($sformatf("%s needs the variant A build", name));
    return codec != null;
  endfunction

  // Cycles from reset to the end of the first frame, for budgets
  static function longint first_frame(dmg_tb_set set);
    return longint'(64 + ENC_SLOTS) * 16 + longint'(set.L) * set.P;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder traffic
  // ---------------------------------------------------------------------------
  function dmg_tb_info_frame info_frame(dmg_tb_set set, info_kind_e kind = INFO_RANDOM, int offset = 0,
                                        int pause_percent = 25);
    dmg_tb_info_frame one = new(set, kind, offset);
    one.pause_percent = pause_percent;
    one.lead_most     = pick(0, 3) == 0 ? 2 * set.P : 3;
    return one;
  endfunction

  // Until the driver stands at a frame boundary with nothing queued
  task wait_boundary();
    codec.driver.background = 0;
    while (!codec.driver.empty()) env.cycles(1);
  endtask

  // Until every frame whose first beat was taken has left the coded output
  task wait_coded();
    wait_boundary();
    while (codec.driver.begun.size() > 0 || codec.coded.running != null) env.cycles(1);
  endtask

  // Until the driver is at a frame boundary, or inside its last frame with
  // at least three positions of input left, so that an APPLY_ENC now binds
  // to the next frame
  task wait_inside();
    codec.driver.background = 0;
    forever begin
      dmg_tb_info_frame current = codec.driver.current;
      int               end_at;
      if (codec.driver.empty()) break;
      if (current != null && codec.driver.queue.size() == 0 && codec.driver.extra == 0 && current.begun) begin
        end_at = current.early_position >= 0 ? current.early_position : current.info_positions();
        if (codec.driver.position + 3 < end_at) break;
      end
      env.cycles(1);
    end
  endtask

  // Shadow set, then APPLY_ENC alone or with APPLY_DEC in one write
  task apply_encoder(dmg_tb_set set, bit with_decoder, bit at_boundary = 1);
    bit [31:0] data;
    if (at_boundary) wait_boundary();
    else wait_inside();
    env.configure(set, 0);
    env.write(REG_COMMAND, with_decoder ? 32'h3 : 32'h2);
    env.read(REG_STATUS, data);
    dmg_tb_log::check(data[STATUS_ENC_CODE +: 4] == 4'(set.code()) && data[STATUS_ENC_PENDING] == (set.code() == 0),
                      $sformatf("STATUS 0x%08h after APPLY_ENC of %s, expected ENC_CODE %0d", data,
                                set.describe(), set.code()));
    if (set.code() == STATUS_OK) codec.driver.applied(set);
    if (with_decoder) env.took(set);
  endtask

  // ENC_ACTIVE, ENC_ACTIVE_L, ENC_ACTIVE_PM and ENC_PENDING once the newest
  // frame took its set
  task expect_encoder(dmg_tb_set set, string what);
    env.expect_reg(REG_ENC_ACTIVE, set.active_word(), '1, {what, ": ENC_ACTIVE"});
    env.expect_reg(REG_ENC_ACTIVE_L, set.active_length(), '1, {what, ": ENC_ACTIVE_L"});
    env.expect_reg(REG_ENC_ACTIVE_PM, set.masks_word(), '1, {what, ": ENC_ACTIVE_PM"});
    env.expect_reg(REG_STATUS, 0, 32'(1) << STATUS_ENC_PENDING, {what, ": ENC_PENDING"});
  endtask

  // Encoder counters and ENC_ERR against the coded monitor, then cleared.
  // The decoder's counter check clears every counter, so this one comes first.
  task check_encoder(string what);
    bit [31:0] data;
    env.read(REG_CNT_ENC_LATE, data);
    dmg_tb_log::check(data == 32'(codec.coded.late_expected),
                      $sformatf("%s: CNT_ENC_LATE %0d, expected %0d", what, data, codec.coded.late_expected));
    env.read(REG_CNT_ENC_LAST, data);
    dmg_tb_log::check(data == 32'(codec.coded.last_expected),
                      $sformatf("%s: CNT_ENC_LAST %0d, expected %0d", what, data, codec.coded.last_expected));
    env.read(REG_IRQ_STATUS, data);
    dmg_tb_log::check(data[EVENT_ENC_ERR] == (codec.coded.late_expected + codec.coded.last_expected != 0),
                      $sformatf("%s: IRQ_STATUS 0x%08h with %0d encoder errors", what, data,
                                codec.coded.late_expected + codec.coded.last_expected));
    env.write(REG_CNT_ENC_LATE, 0);
    env.write(REG_CNT_ENC_LAST, 0);
    env.write(REG_IRQ_STATUS, 32'(1) << EVENT_ENC_ERR);
    codec.coded.late_expected = 0;
    codec.coded.last_expected = 0;
  endtask

  // Every looped frame decoded and every position out
  task wait_loop(string what);
    wait_coded();
    env.wait_quiet();
    check_encoder(what);
    env.check_counters(what);
  endtask

  // A reset that abandons whatever the information driver holds
  task start_codec();
    codec.driver.background = 0;
    env.reset();
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_walk: walking ones through the encoder and the decoder
// -----------------------------------------------------------------------------
class dmg_t_codec_walk extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_walk", env);
  endfunction

  task body();
    dmg_tb_set set   = draw(40, 32);
    int        count = plusarg("FRAMES", 4);
    longint    compared;
    if (!variant_a_build()) return;
    env.budget = first_frame(set) + longint'(count + set.W + 4) * set.L * set.P + 8000;
    start_codec();
    codec.coded.loop = 1;
    apply_encoder(set, 1);
    compared = codec.hard.frames_compared;

    // Each frame's one starts at another lane, so every lane of both streams walks
    for (int n = 0; n < count; n++)
      codec.driver.send(info_frame(set, n == count - 1 ? INFO_RANDOM : INFO_WALKING, n * set.L, pick(5, 40)));
    wait_loop("walking ones");
    expect_encoder(set, "walking ones");
    dmg_tb_log::check(codec.hard.frames_compared - compared == count,
                      $sformatf("%0d looped frames compared bit by bit, %0d sent",
                                codec.hard.frames_compared - compared, count));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_tlast: late beats, early and missing TLAST
// -----------------------------------------------------------------------------
class dmg_t_codec_tlast extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_tlast", env);
  endfunction

  task body();
    dmg_tb_set        set = draw(32, 32);
    dmg_tb_info_frame one;
    dmg_tb_info_frame on_cutoff[$];
    int               last_position;
    if (!variant_a_build()) return;
    env.budget = first_frame(set) + longint'(12 + set.W) * set.L * set.P + 10_000;
    start_codec();
    codec.coded.loop = 1;
    apply_encoder(set, 1);
    last_position = set.L - set.tails() - 1;

    // A late beat inside the frame, and one in the last position
    one = info_frame(set);
    one.late_position = pick(1, last_position - 1);
    one.late_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);
    one = info_frame(set, INFO_WALKING, 3);
    one.late_position = last_position;
    one.late_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);

    // Early TLAST, on the first beat of a frame too
    one = info_frame(set);
    one.early_position = pick(1, last_position - 1);
    one.early_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);
    one = info_frame(set, INFO_WALKING, 5);
    one.early_position = 0;
    one.early_beat     = 0;
    codec.driver.send(one);

    // TLAST missing, with excess beats up to the next TLAST
    one = info_frame(set);
    one.extra_beats = pick(1, 12);
    codec.driver.send(one);
    one = info_frame(set);
    one.extra_beats = 1;
    codec.driver.send(one);

    // An early TLAST on a late beat is still honoured
    one = info_frame(set);
    one.late_position  = pick(1, last_position - 1);
    one.late_beat      = pick(0, one.beats() - 2);
    one.early_position = one.late_position;
    one.early_beat     = one.late_beat;
    codec.driver.send(one);

    // The due TLAST on a late beat
    one = info_frame(set);
    one.late_position = last_position;
    one.late_beat     = one.beats() - 1;
    codec.driver.send(one);

    // The due TLAST, and an early one, on a beat taken in its cutoff cycle,
    // which is still present
    one = info_frame(set);
    one.cutoff_position = last_position;
    one.cutoff_beat     = one.beats() - 1;
    codec.driver.send(one);
    on_cutoff.push_back(one);
    one = info_frame(set);
    one.early_position  = pick(2, last_position - 1);
    one.early_beat      = pick(0, one.beats() - 1);
    one.cutoff_position = one.early_position;
    one.cutoff_beat     = one.early_beat;
    codec.driver.send(one);
    on_cutoff.push_back(one);

    codec.driver.send(info_frame(set, INFO_WALKING, 7));
    wait_loop("late beats and TLAST");
    expect_encoder(set, "late beats and TLAST");
    foreach (on_cutoff[k]) begin
      int     p     = on_cutoff[k].cutoff_position;
      longint taken = on_cutoff[k].accepted[p][on_cutoff[k].cutoff_beat];
      dmg_tb_log::check(taken == on_cutoff[k].cutoff(p),
                        $sformatf("%s: beat taken at cycle %0d, cutoff at %0d", on_cutoff[k].describe(), taken,
                                  on_cutoff[k].cutoff(p)));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_reset: the reset in mid-traffic, then accesses in the first cycle
// -----------------------------------------------------------------------------
class dmg_t_codec_reset extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_reset", env);
  endfunction

  // Reset held for hold cycles from the next edge; an APB read, an
  // information beat and a line start of frame in the first cycle after it.
  // A hold of 2 or more lets both streams queue their frames inside the reset.
  task reset_and_access(int hold, string what);
    dmg_tb_set        shipped = new();
    dmg_tb_info_frame info    = info_frame(shipped, INFO_WALKING, pick(0, M - 1), 0);
    dmg_tb_frame      line;
    longint           release_at;
    env.cycles(1);
    release_at     = now() + hold;
    info.lead_most = 0;
    line           = frame(shipped, DATA_CODEWORD);
    line.start_at  = release_at;
    fork
      env.reset(hold, 0);
      begin
        env.cycles(1);
        codec.driver.send(info);
        env.send(line);
      end
      env.expect_reg(REG_ID, ID_EXPECTED, '1, {what, ": access set up in the first cycle"},
                     release_at + 1);
    join
    dmg_tb_log::check(env.apb.last_access == release_at + 1,
                      $sformatf("%s: access at cycle %0d, reset released at %0d", what, env.apb.last_access,
                                release_at));
    wait_coded();
    dmg_tb_log::check(info.accepted[0][0] == release_at,
                      $sformatf("%s: first information beat taken at cycle %0d, reset released at %0d", what,
                                info.accepted[0][0], release_at));
    dmg_tb_log::check(info.sof == release_at + longint'(64 + ENC_SLOTS) * 16,
                      $sformatf("%s: first coded frame %0d cycles after reset, %0d slots of 16 expected", what,
                                info.sof - release_at, 64 + ENC_SLOTS));
    env.wait_quiet();
    dmg_tb_log::check(line.fate == FATE_ACCEPTED && line.sof_cycle == release_at,
                      $sformatf("%s: line start of frame at cycle %0d %s", what, line.sof_cycle, line.fate.name()));
    check_encoder(what);
    env.check_counters(what);
  endtask

  task body();
    dmg_tb_set        set = draw(24, 24);
    dmg_tb_info_frame one;
    bit [31:0]        data;
    if (!variant_a_build()) return;

    // +PMRANDOM=1 always runs the traffic before the first reset punctured
    if (dmg_tb_set::pm_random && !set.punctured()) begin
      set.set_family(pick(1, 4));
      if (set.code() != STATUS_OK) set.P = set.least_p();
    end
    env.budget = 12 * first_frame(set) + 20 * longint'(set.L) * set.P + 20_000;
    start_codec();

    // Reset with every part busy: information input, coded output, decoder
    codec.coded.loop = 1;
    apply_encoder(set, 1);
    for (int n = 0; n < 3; n++) codec.driver.send(info_frame(set, INFO_RANDOM, 0, pick(10, 50)));
    while (codec.coded.frames_checked == 0) env.cycles(1);
    env.cycles(pick(1, set.L * set.P - 1));
    codec.coded.loop = 0;
    reset_and_access(pick(2, 5), "reset with the encoder and decoder busy");

    // Reset while the information input waits at a full buffer
    for (int n = 0; n < 2; n++) codec.driver.send(info_frame(env.applied, INFO_RANDOM, 0, 0));
    env.cycles(pick(20, 400));
    reset_and_access(pick(2, 5), "reset with a full information buffer");

    // Reset in the middle of a late beat's wait and with a missing TLAST dropping
    one = info_frame(env.applied);
    one.late_position = pick(2, env.applied.L - env.applied.tails() - 1);
    one.late_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);
    while (one.sof < 0 || now() <= one.cutoff(one.late_position)) env.cycles(1);
    env.cycles(pick(1, 30));
    reset_and_access(pick(2, 5), "reset after a late beat");
    one = info_frame(env.applied);
    one.extra_beats = 40;
    codec.driver.send(one);
    while (!(codec.driver.current == one && codec.driver.extra > 0 && codec.driver.extra < 30)) env.cycles(1);
    reset_and_access(pick(2, 5), "reset while excess beats are dropped");

    // ENC_EN and CTRL after reset
    env.expect_reg(REG_CTRL, 32'h3, '1, "CTRL after reset");
    env.expect_reg(REG_STATUS, 32'(STATUS_NONE) << STATUS_ENC_CODE, 32'hF0 | (32'(1) << STATUS_ENC_PENDING),
                   "ENC_CODE after reset");
    env.read(REG_ENC_ACTIVE, data);
    dmg_tb_log::check(data == env.applied.active_word(), $sformatf("ENC_ACTIVE 0x%08h after reset", data));
    env.expect_reg(REG_CFG_PM, 0, '1, "CFG_PM after reset");
    env.expect_reg(REG_ENC_ACTIVE_PM, 0, '1, "ENC_ACTIVE_PM after reset");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_random: random sets for both sides, looped with SYNC_SET
// -----------------------------------------------------------------------------
class dmg_t_codec_random extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_random", env);
  endfunction

  function dmg_tb_info_frame random_frame(dmg_tb_set set);
    dmg_tb_info_frame one  = info_frame(set, pick(0, 3) == 0 ? INFO_WALKING : INFO_RANDOM, pick(0, M - 1),
                                        pick(0, 60));
    int               draw = pick(0, 9);
    int               last_position = set.L - set.tails() - 1;
    if (draw == 0) begin
      one.late_position = pick(1, last_position);
      one.late_beat     = pick(0, one.beats() - 1);
    end else if (draw == 1) begin
      one.early_position = pick(0, last_position - 1);
      one.early_beat     = pick(0, one.beats() - 1);
    end else if (draw == 2) begin
      one.extra_beats = pick(1, 8);
    end
    return one;
  endfunction

  task body();
    int               count = plusarg("SETS", 3);
    dmg_tb_set        sets[$];
    dmg_tb_info_frame marked;
    longint           compared;
    longint           sent  = 0;
    int               carrier;
    if (!variant_a_build()) return;
    start_codec();
    env.capability();

    // The looped frames are compared with the information sent, so the
    // corner tables, whose two columns meet the same checks, stay out
    dmg_tb_set::corners = 0;
    carrier = es_carrier(count);
    for (int s = 0; s < count; s++) begin
      sets.push_back(pick(0, 4) == 0 ? draw(128, 24) : draw(48, 40));
      if (s == carrier) sets[s].ES = 1;
      dmg_tb_log::check(sets[s].no_weight_two(),
                        $sformatf("plan: %s has a phase whose columns meet the same checks", sets[s].describe()));
    end
    dmg_tb_set::corners = 1;
    env.budget = first_frame(env.applied) + 20_000;
    foreach (sets[s]) env.budget += longint'(4 + ENC_SLOTS + 1) * sets[s].L * sets[s].P + longint'(ENC_SLOTS + 1) * 255;
    env.write(REG_CTRL, 32'h7);
    codec.coded.loop       = 1;
    codec.coded.noise_case = env.stimulus.has_noise() ? pick(0, 15) : -1;
    compared = codec.hard.frames_compared;

    // With SYNC_SET the decoder takes each set at the first frame coded with
    // it. The next set is applied at a frame boundary or while the last frame
    // of the set before is still coming in, but only once the decoder took
    // the set before, because an APPLY_DEC replaces a pending set.
    foreach (sets[s]) begin
      int frames   = pick(1, 3);
      bit boundary = pick(0, 1);
      if (marked != null)
        while (marked.sof < 0 || now() < marked.sof + 4) begin
          if (marked.lost) break;
          env.cycles(1);
        end
      if (pick(0, 1) == 0) begin
        apply_encoder(sets[s], 1, boundary);
      end else begin
        if (boundary) wait_boundary();
        else wait_inside();
        env.configure(sets[s], 0);
        env.apply_dec();
        apply_encoder(sets[s], 0, boundary);
        env.took(sets[s]);
      end
      for (int n = 0; n < frames; n++) begin
        dmg_tb_info_frame one = random_frame(sets[s]);
        if (n == 0) marked = one;

        // Noise may settle no row block, so the carrier's first frame is
        // looped without it
        if (s == carrier && n == 0) one.noise_free = 1;
        codec.driver.send(one);
      end
      sent += frames;

      // ENC_EN low for a while holds the next first beat
      if (pick(0, 2) == 0) begin
        env.cycles(pick(20, 400));
        env.write(REG_CTRL, 32'h5);
        env.cycles(pick(20, 600));
        env.write(REG_CTRL, 32'h7);
      end
    end
    wait_loop("random sets");
    expect_encoder(sets[sets.size() - 1], "random sets");
    dmg_tb_log::check(codec.hard.frames_compared - compared == sent,
                      $sformatf("%0d looped frames decoded, %0d sent", codec.hard.frames_compared - compared, sent));
    dmg_tb_log::check(env.line.recon_expected == 0, "a looped frame was lost to a W or P change");

    // The sets, I = 1 among them, and the noise case are drawn at random, so
    // no frame through noise has to decode unless +COMPARED asks for some.
    if (codec.coded.noise_case >= 0) begin
      int least = plusarg("COMPARED", 0);
      dmg_tb_log::check(codec.hard.noisy_compared >= least,
                        $sformatf("%0d frames through noise compared bit for bit, at least %0d expected",
                                  codec.hard.noisy_compared, least));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_regs: encoder registers, refusals, the set take and ENC_EN
// -----------------------------------------------------------------------------
class dmg_t_codec_regs extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_regs", env);
  endfunction

  task expect_codes(int dec_code, int enc_code, bit enc_pending, string what);
    bit [31:0] data;
    env.read(REG_STATUS, data);
    dmg_tb_log::check(data[3:0] == 4'(dec_code) && data[STATUS_ENC_CODE +: 4] == 4'(enc_code) &&
                      data[STATUS_ENC_PENDING] == enc_pending,
                      $sformatf("%s: STATUS 0x%08h, expected DEC_CODE %0d ENC_CODE %0d ENC_PENDING %0b", what,
                                data, dec_code, enc_code, enc_pending));
  endtask

  task refused(int code);
    bit [31:0] data;
    env.read(REG_IRQ_STATUS, data);
    dmg_tb_log::check(data[EVENT_REFUSED] == (code != STATUS_OK),
                      $sformatf("IRQ_STATUS 0x%08h after an APPLY_ENC with code %0d", data, code));
    env.write(REG_IRQ_STATUS, 32'(1) << EVENT_REFUSED);
  endtask

  // A frame sent back to back after one whose input ends on its first
  // position: its first beat waits for that frame's start and is taken in
  // the cycle after the start's cutoff
  task take_race(dmg_tb_set running, dmg_tb_set next, int offset, string what);
    dmg_tb_info_frame first     = info_frame(running, INFO_RANDOM, 0, 0);
    dmg_tb_info_frame truncated = info_frame(running, INFO_RANDOM, 0, 0);
    dmg_tb_info_frame racer     = info_frame(running, INFO_WALKING, pick(0, M - 1), 0);
    dmg_tb_info_frame after     = info_frame(next, INFO_RANDOM, 0, 0);
    longint           take_at;
    truncated.early_position = 0;
    truncated.early_beat     = truncated.beats() - 1;
    first.lead_most          = 0;
    truncated.lead_most      = 0;
    racer.lead_most          = 0;
    codec.driver.send(first);
    codec.driver.send(truncated);
    codec.driver.send(racer);
    env.configure(next, 0);
    while (first.sof < 0) env.cycles(1);
    take_at = first.sof + longint'(running.L - 1) * running.P - 1;
    env.write(REG_COMMAND, 32'h2, 4'hF, take_at + offset);
    codec.driver.applied(next);

    // Taken when the APPLY completed one cycle before the first beat
    if (offset < 0) begin
      racer.set     = next.copy();
      racer.new_set = 1;
      codec.driver.encoder_new_set = 0;
    end
    codec.driver.send(after);
    wait_coded();
    dmg_tb_log::check(racer.accepted[0][0] == take_at,
                      $sformatf("%s: racing frame taken at cycle %0d, expected %0d", what, racer.accepted[0][0],
                                take_at));
    expect_encoder(next, what);
  endtask

  task body();
    dmg_tb_set        shipped = new();
    dmg_tb_set        good    = draw(40, 24);
    dmg_tb_set        other;
    dmg_tb_set        bad;
    dmg_tb_info_frame one;
    bit [31:0]        data;
    longint           access;
    int               codes[$] = '{STATUS_W_RANGE, STATUS_I_RANGE, STATUS_P_RANGE, STATUS_L_RANGE,
                                   STATUS_T_RANGE, STATUS_FIT_SLOT, STATUS_FIT_WB};
    if (!variant_a_build()) return;
    env.budget = 20 * first_frame(good) + 20_000;
    start_codec();
    env.capability();

    // Reset values
    env.expect_reg(REG_CTRL, 32'h3, '1, "CTRL");
    env.expect_reg(REG_ENC_ACTIVE, shipped.active_word(), '1, "ENC_ACTIVE");
    env.expect_reg(REG_ENC_ACTIVE_L, shipped.active_length(), '1, "ENC_ACTIVE_L");
    env.expect_reg(REG_CNT_ENC_LATE, 0, '1, "CNT_ENC_LATE");
    env.expect_reg(REG_CNT_ENC_LAST, 0, '1, "CNT_ENC_LAST");
    expect_codes(STATUS_NONE, STATUS_NONE, 0, "after reset");
    env.write(REG_ENC_ACTIVE, '1, 4'hF, -1, 1);
    env.write(REG_ENC_ACTIVE_L, '1, 4'hF, -1, 1);

    // Every refusal code through APPLY_ENC alone, then through both APPLY bits
    foreach (codes[k]) begin
      bad = draw(64, 64);
      case (codes[k])
        STATUS_W_RANGE:  bad.W = pick(0, 1) ? 3 : dmg_tb_set::w_most + 1;
        STATUS_I_RANGE:  bad.I = pick(0, 1) ? 0 : 9;
        STATUS_P_RANGE:  bad.P = pick(0, 1) ? 7 : 0;
        STATUS_L_RANGE:  bad.L = pick(0, 1) ? 15 : 513;
        STATUS_T_RANGE:  bad.T = pick(0, 1) ? 0 : 5;
        STATUS_FIT_SLOT: begin bad.W = dmg_tb_set::w_most; bad.I = 3; bad.P = 16; end
        default:         begin bad.W = 4; bad.I = 4; bad.P = 19; end
      endcase
      dmg_tb_log::check(bad.code() == codes[k], $sformatf("plan: %s refuses with %0d", bad.describe(), bad.code()));
      env.configure(bad, 0);
      env.write(REG_COMMAND, 32'h2);
      expect_codes(STATUS_NONE, codes[k], 0, "refused APPLY_ENC");
      refused(codes[k]);
    end
    env.configure(bad, 0);
    env.write(REG_COMMAND, 32'h3);
    expect_codes(codes[codes.size() - 1], codes[codes.size() - 1], 0, "refused APPLY of both sides");
    refused(STATUS_FIT_WB);

    // Pending, replaced, kept by a refusal, taken by the next frame
    other = draw(40, 24);
    env.configure(other, 0);
    env.write(REG_COMMAND, 32'h2);
    expect_codes(STATUS_FIT_WB, STATUS_OK, 1, "APPLY_ENC accepted");
    env.configure(good, 0);
    env.write(REG_COMMAND, 32'h2);
    bad = good.copy();
    bad.T = 0;
    env.configure(bad, 0);
    env.write(REG_COMMAND, 32'h2);
    expect_codes(STATUS_FIT_WB, STATUS_T_RANGE, 1, "refused while pending");
    refused(STATUS_T_RANGE);
    env.expect_reg(REG_ENC_ACTIVE, shipped.active_word(), '1, "ENC_ACTIVE before the take");
    codec.driver.applied(good);

    // ENC_EN = 0 holds the first beat, ENC_EN = 1 lets it in one cycle after the write
    env.write(REG_CTRL, 32'h1);
    one = info_frame(good, INFO_WALKING, 1, 20);
    one.lead_most = 0;
    codec.driver.send(one);
    env.cycles(pick(50, 300));
    dmg_tb_log::check(one.accepted[0][0] < 0, "first beat taken with ENC_EN = 0");
    expect_codes(STATUS_FIT_WB, STATUS_T_RANGE, 1, "ENC_EN = 0 keeps the set pending");
    access = now() + 4;
    env.write(REG_CTRL, 32'h3, 4'hF, access);
    env.cycles(2);
    dmg_tb_log::check(one.accepted[0][0] == access + 1,
                      $sformatf("first beat after ENC_EN = 1 taken at cycle %0d, the write completed at %0d",
                                one.accepted[0][0], access));
    expect_codes(STATUS_FIT_WB, STATUS_T_RANGE, 0, "after the take");
    env.expect_reg(REG_ENC_ACTIVE, good.active_word(), '1, "ENC_ACTIVE after the take");
    wait_coded();
    expect_encoder(good, "first frame of the applied set");

    // APPLY_ENC in the cycle of a first beat stays pending, one cycle earlier is taken
    other = good.copy();
    other.I = good.I == 1 ? 2 : 1;
    if (other.code() != STATUS_OK) other.I = good.I;
    other.T = pick(1, T_MAX);
    other.fill(TABLE_RANDOM);
    take_race(good, other, 0, "APPLY_ENC in the cycle of the first beat");
    good = other;
    other = good.copy();
    other.fill(TABLE_RANDOM);
    take_race(good, other, -1, "APPLY_ENC one cycle before the first beat");
    check_encoder("encoder registers");
  endtask
endclass

`include "dmg_tb_tests_punct_codec.svh"

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_codec_test(string name, dmg_tb_env env);
  dmg_t_codec_walk   walk;
  dmg_t_codec_tlast  tlast;
  dmg_t_codec_reset  reset;
  dmg_t_codec_random random;
  dmg_t_codec_regs   regs;
  case (name)
    "t_codec_walk":   begin walk   = new(env); return walk;   end
    "t_codec_tlast":  begin tlast  = new(env); return tlast;  end
    "t_codec_reset":  begin reset  = new(env); return reset;  end
    "t_codec_random": begin random = new(env); return random; end
    "t_codec_regs":   begin regs   = new(env); return regs;   end
    default:          return make_punct_codec_test(name, env);
  endcase
endfunction
