// =============================================================================
// dmg_tb_tests_punct.svh : directed tests of parity puncturing
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_pm_test extends dmg_tb_r_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // A set of q quarters with the given W, I, P and L and family member m,
  // the rest drawn
  function dmg_tb_set masked(int q, int w, int i, int p, int l, int m, table_kind_e kind = TABLE_RANDOM);
    dmg_tb_set set = new();
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.T = pick(1, T_MAX);
    set.J = pick(J_LEAST, DL);
    set.Z = q * QUARTER;
    set.Q = q;
    set.set_family(m);
    set.fill(kind);
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("test plan set %s does not fit (code %0d)", set.describe(), set.code()));
    return set;
  endfunction

  // Random masks that leave at most most parity beats and at least one in
  // every phase at q quarters. Bits at and above 2Q are drawn too.
  static function void random_masks(dmg_tb_set set, int most);
    int q = set.quarters();
    do foreach (set.PM[phase]) set.PM[phase] = pick(0, 255);
    while (set.punct_all() || set.n_max() > most || set.n_max() == 2 * q);
    set.member = -1;
  endfunction

  // Masks that leave exactly one parity beat of every phase, a random one,
  // with the ignored bits above 2Q drawn
  static function void one_beat_masks(dmg_tb_set set);
    int q     = set.quarters();
    int lower = (1 << (2 * q)) - 1;
    foreach (set.PM[phase]) set.PM[phase] = (pick(0, 255) & ~lower) | (lower & ~(1 << pick(0, 2 * q - 1)));
    set.member = -1;
  endfunction

  // Latency figures from here on
  function void fresh_latency();
    env.latency.emitted     = 0;
    env.latency.latency_min = -1;
    env.latency.latency_max = -1;
  endfunction

  // Every position of the frames out once, each at exactly (W + 2) P
  // cycles from its reference, on one grid
  function void expect_exact(dmg_tb_frame frames[$], string what);
    longint positions = 0;
    longint expected  = longint'(frames[0].set.W + 2) * frames[0].P();
    foreach (frames[n]) begin
      dmg_tb_log::check(frames[n].fate == FATE_ACCEPTED,
                        $sformatf("%s: frame %0d %s in the plan", what, frames[n].id, frames[n].fate.name()));
      positions += frames[n].L();
    end
    dmg_tb_log::check(env.latency.emitted == positions,
                      $sformatf("%s: %0d positions emitted, %0d sent", what, env.latency.emitted, positions));
    dmg_tb_log::check(env.latency.latency_min == expected && env.latency.latency_max == expected,
                      $sformatf("%s: latency from %0d to %0d cycles, expected %0d throughout", what,
                                env.latency.latency_min, env.latency.latency_max, expected));
    $display("%s: %0d frames, %0d positions, latency min %0d max %0d cycles", what, frames.size(),
             env.latency.emitted, env.latency.latency_min, env.latency.latency_max);
  endfunction

  // Frames of one set back to back, the first after idle
  task burst(dmg_tb_set set, int count, ref dmg_tb_frame sent[$]);
    env.configure(set);
    for (int k = 0; k < count; k++) begin
      dmg_tb_frame one = frame(set, k == 0 ? DATA_CODEWORD : env.any_data(), 0, k == 0);
      env.send(one);
      sent.push_back(one);
    end
    env.took(set);
  endtask

  task expect_masks(dmg_tb_set set, string what, longint at = -1);
    env.expect_reg(REG_DEC_ACTIVE_PM, set.masks_word(), '1, {what, ": DEC_ACTIVE_PM"}, at);
  endtask

  // The applied set read back whole
  task expect_applied(dmg_tb_set set, string what);
    env.expect_reg(REG_DEC_ACTIVE, set.active_word(), '1, {what, ": DEC_ACTIVE"});
    env.expect_reg(REG_DEC_ACTIVE_L, set.active_length(), '1, {what, ": DEC_ACTIVE_L"});
    expect_masks(set, what);
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_one_beat: one parity beat left in every phase, position L - 1 in
// each of the four phases, back to back
// -----------------------------------------------------------------------------
class dmg_t_pm_one_beat extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_one_beat", env);
  endfunction

  task body();
    int lengths[$] = '{16, 17, 18, 19};
    env.budget = 80_000;
    start();
    for (int round = 0; round < 2; round++) begin
      int        q    = round == 0 ? QUARTERS : pick(1, QUARTERS - 1);
      dmg_tb_set base = masked(q, 5, 2, 16, 16, 0);
      dmg_tb_set sets[$];
      bit        phases[PHASES];
      one_beat_masks(base);
      base.P = base.least_p();
      if (base.n_max() != 1 || base.code() != STATUS_OK)
        dmg_tb_log::fail($sformatf("plan: %s leaves %0d beats, code %0d", base.describe(), base.n_max(), base.code()));
      lengths.shuffle();
      foreach (lengths[k]) begin
        dmg_tb_set one = base.copy();
        one.L = lengths[k];
        if (k % 2 == 1) one.fill(TABLE_RANDOM);
        sets.push_back(one);
        phases[(one.L - 1) % PHASES] = 1;
      end
      foreach (phases[phase])
        if (!phases[phase]) dmg_tb_log::fail($sformatf("plan: position L - 1 never has phase %0d", phase));
      fresh_latency();
      chain(sets, $sformatf("one parity beat per phase at Z = %0d P = %0d", base.Z, base.P));
      dmg_tb_log::check(env.latency.emitted == 16 + 17 + 18 + 19 &&
                        env.latency.latency_min == longint'(base.W + 2) * base.P &&
                        env.latency.latency_max == longint'(base.W + 2) * base.P,
                        $sformatf("one beat at Z = %0d: %0d positions, latency %0d to %0d, expected 70 at %0d",
                                  base.Z, env.latency.emitted, env.latency.latency_min, env.latency.latency_max,
                                  (base.W + 2) * base.P));
      expect_masks(sets[sets.size() - 1], "one beat per phase");
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_refusals: PUNCT_ALL and FIT_BEATS refused with the applied set kept,
// then frames back to back at P = 3Q
// -----------------------------------------------------------------------------
class dmg_t_pm_refusals extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_refusals", env);
  endfunction

  // Refused while nothing is pending: the applied set stays and decodes
  task refuse(dmg_tb_set bad, int code, dmg_tb_set kept, string what);
    expect_refusal(bad, code, what);
    env.expect_status(code, 0, what);
    expect_applied(kept, what);
  endtask

  task body();
    dmg_tb_set   kept = masked(QUARTERS, 5, 2, 14, 20, 2);
    dmg_tb_set   bad;
    dmg_tb_set   tight;
    dmg_tb_frame sent[$];
    env.budget = 60_000;
    start();

    // A punctured set applied and taken
    burst(kept, 1, sent);
    env.wait_quiet();
    expect_applied(kept, "applied member 2");

    // A phase with every parity beat punctured, at Z = M and, through the
    // mask bits below 2Q alone, at Z = M/2
    bad = kept.copy();
    bad.P = 16;
    bad.set_masks(0, 0, 'hFF, 0);
    refuse(bad, STATUS_PUNCT_ALL, kept, "all parity beats of phase 2 at Z = M");
    bad = kept.copy();
    bad.set_z(2 * QUARTER);
    bad.set_masks(0, 'hF0, 'h0F, 'h12);
    refuse(bad, STATUS_PUNCT_ALL, kept, "phase 2 sends none of its 4 beats at Z = M/2");
    bad.set_masks('h0F, 'h0F, 'h0F, 'h0F);
    refuse(bad, STATUS_PUNCT_ALL, kept, "every phase punctured whole at Z = M/2");

    // P below 2Q + n_max, and below 3Q with n_max small (design review L6)
    bad = kept.copy();
    bad.set_family(4);
    bad.P = 11;
    refuse(bad, STATUS_FIT_BEATS, kept, "member 4 at P = 11, Z = M");
    bad = kept.copy();
    bad.set_masks('hFC, 'hF3, 'hCF, 'h3F);
    bad.P = 3 * QUARTERS - 1;
    refuse(bad, STATUS_FIT_BEATS, kept, "two beats per phase at P = 3Q - 1, Z = M");
    bad = masked(3, 6, 1, 12, 20, 0);
    one_beat_masks(bad);
    bad.P = 8;
    refuse(bad, STATUS_FIT_BEATS, kept, "one beat per phase at P = 3Q - 1, Z = 3M/4");

    // Design review L6: one beat per phase at P = 9, Z = M
    bad = masked(QUARTERS, 8, 1, 16, 20, 0);
    bad.set_masks('hFE, 'hFE, 'hFE, 'hFE);
    bad.P = 9;
    refuse(bad, STATUS_FIT_BEATS, kept, "every mask 0xFE at W = 8, I = 1, P = 9, Z = M");

    // FIT_BEATS comes before PUNCT_ALL
    bad = kept.copy();
    bad.set_masks('hFF, 0, 0, 0);
    bad.P = 15;
    refuse(bad, STATUS_FIT_BEATS, kept, "phase 0 punctured whole at P = 15");

    // The kept set still decodes
    sent.delete();
    env.send(frame(kept, DATA_CODEWORD));
    env.wait_quiet();
    env.check_counters("after the refusals");

    // The L6 masks at P = 3Q accepted, frames back to back
    tight = masked(QUARTERS, 8, 1, 16, 20, 0);
    tight.set_masks('hFE, 'hFE, 'hFE, 'hFE);
    tight.P = 3 * QUARTERS;
    dmg_tb_log::check(tight.code() == STATUS_OK,
                      $sformatf("plan: %s is refused with %0d", tight.describe(), tight.code()));
    sent.delete();
    fresh_latency();
    burst(tight, 2, sent);
    env.wait_quiet();
    expect_exact(sent, "every mask 0xFE at P = 3Q");
    expect_applied(tight, "every mask 0xFE at P = 3Q");
    env.check_counters("every mask 0xFE at P = 3Q");

    // P = 3Q accepted, frames back to back with tails and TLAST
    tight = masked(QUARTERS, 5, 2, 16, 17, 0);
    random_masks(tight, QUARTERS);
    tight.P = 3 * QUARTERS;
    sent.delete();
    fresh_latency();
    burst(tight, 3, sent);
    env.wait_quiet();
    expect_exact(sent, "P = 3Q at Z = M");
    expect_applied(tight, "P = 3Q at Z = M");
    env.check_counters("P = 3Q at Z = M");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_family: member 4 at Z = M and P = 12, then at Z = 3M/4 and P = 9,
// frames back to back with exact latency
// -----------------------------------------------------------------------------
class dmg_t_pm_family extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_family", env);
  endfunction

  task body();
    dmg_tb_set   full  = masked(QUARTERS, 6, 2, 12, 24, 4);
    dmg_tb_set   three = masked(3, 6, 1, 9, 24, 4);
    dmg_tb_frame sent[$];
    env.budget = dmg_tb_env::cost(full, 3) + dmg_tb_env::cost(three, 3) + 5000;
    start();

    // Masks of member 4 from the table of the nested family
    dmg_tb_log::check(full.masks_word() == 32'h55AA_55AA && full.least_p() == 12,
                      $sformatf("plan: member 4 at Z = M is %s, smallest P %0d", full.describe(), full.least_p()));
    for (int phase = 0; phase < PHASES; phase++)
      dmg_tb_log::check(three.n_sent(phase) == 3 && three.smallest_p() == 9,
                        $sformatf("plan: member 4 at Z = 3M/4 sends %0d beats in phase %0d", three.n_sent(phase), phase));

    fresh_latency();
    burst(full, 3, sent);
    env.wait_quiet();
    expect_exact(sent, "member 4 at Z = M, P = 12");
    env.check_counters("member 4 at Z = M");

    sent.delete();
    fresh_latency();
    burst(three, 3, sent);
    env.wait_quiet();
    expect_exact(sent, "member 4 at Z = 3M/4, P = 9");
    expect_applied(three, "member 4 at Z = 3M/4");
    env.check_counters("member 4 at Z = 3M/4");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_slot_drop: 64 frames at the smallest P that fits W = 6, I = 2 and
// member 4, none of their positions dropped
// -----------------------------------------------------------------------------
class dmg_t_pm_slot_drop extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_slot_drop", env);
  endfunction

  task body();
    int        frames = plusarg("FRAMES", 64);
    dmg_tb_set set    = new();
    longint    first;
    start();
    set.W = 6;
    set.I = 2;
    set.set_family(4);
    set.P = set.least_p();
    if (set.P != 12 || set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("plan: smallest P of %s is %0d, 12 expected", set.describe(), set.P));
    env.budget = dmg_tb_env::cost(set, frames) + 3000;
    env.configure(set);
    for (int k = 0; k < frames; k++)
      env.send(frame(set, env.stimulus.has_noise() ? DATA_NOISY : DATA_CODEWORD, 0, k == 0));
    env.took(set);
    env.wait_quiet();
    first = env.line.send_next - longint'(frames) * set.L * set.P;
    expect_latency(set, frames, first, "slot drop at the smallest P");
    dmg_tb_log::check(env.line.recon_expected == 0 && env.latency.lost == 0, "a frame was dropped in the plan");
    env.check_counters("slot drop at the smallest P");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_change: a mask change requested inside a frame takes the next frame,
// and frames with other masks, Z and J back to back both ways
// -----------------------------------------------------------------------------
class dmg_t_pm_change extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_change", env);
  endfunction

  task body();
    dmg_tb_set   plain = masked(QUARTERS, 6, 2, 16, 20, 0);
    dmg_tb_set   masked_later;
    dmg_tb_set   sets[$];
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      next_sof;
    int          wide[][3]  = '{'{4, 4, 0}, '{2, 3, 4}, '{4, 4, -1}, '{3, 3, 2}, '{1, 4, 1}, '{4, 3, 4},
                                '{4, 3, 0}, '{3, 4, 4}, '{4, 4, 3}};
    int          tight[][3] = '{'{4, 4, 4}, '{2, 3, -1}, '{3, 4, 2}, '{4, 3, -1}, '{1, 3, 0}, '{4, 4, 4}};
    env.budget = 120_000;
    start();

    // APPLY in the middle of a frame: the next frame takes the masks
    masked_later = plain.copy();
    masked_later.set_family(4);
    env.configure(plain);
    one = frame(plain, DATA_CODEWORD, 0, 1);
    env.send(one);
    env.took(plain);
    env.wait_started(one);
    env.wait_cycle(one.sof_cycle + longint'(pick(1, 4)) * plain.P + pick(0, plain.P - 1));
    env.configure(masked_later);
    expect_masks(plain, "masks applied inside a frame");
    two = frame(masked_later, DATA_CODEWORD);
    env.send(two);
    next_sof = one.sof_cycle + longint'(plain.L) * plain.P;
    expect_masks(plain, "before the start of frame", next_sof - 3);
    wait_scheduled(two);
    dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == next_sof,
                      $sformatf("frame with new masks starts at cycle %0d (%s), back to back is %0d", two.sof_cycle,
                                two.fate.name(), next_sof));
    expect_masks(masked_later, "after the start of frame", next_sof + 8);
    env.took(masked_later);
    env.wait_quiet();
    env.check_counters("mask change inside a frame");

    // Masks, Z and J back to back at P = 16: quarters, J, member (-1 random)
    foreach (wide[k]) begin
      dmg_tb_set one_set = masked(wide[k][0], 6, 2, 16, pick(16, 20), wide[k][2] < 0 ? 0 : wide[k][2]);
      one_set.J = wide[k][1];
      one_set.fill(TABLE_RANDOM);
      if (wide[k][2] < 0) random_masks(one_set, 2 * wide[k][0]);
      sets.push_back(one_set);
    end
    chain(sets, "masks, Z and J back to back at P = 16");
    expect_masks(sets[sets.size() - 1], "last of the chain at P = 16");

    // The same below 4Q at Z = M, P = 12
    sets.delete();
    foreach (tight[k]) begin
      dmg_tb_set one_set = masked(tight[k][0], 6, 2, 12, pick(16, 20), tight[k][2] < 0 ? 4 : tight[k][2]);
      one_set.J = tight[k][1];
      one_set.fill(TABLE_RANDOM);
      if (tight[k][2] < 0) random_masks(one_set, 12 - 2 * tight[k][0]);
      sets.push_back(one_set);
    end
    chain(sets, "masks, Z and J back to back at P = 12");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_cadence: beats in punctured cycles next to frame boundaries, and the
// other cadence errors on a punctured cadence
// -----------------------------------------------------------------------------
class dmg_t_pm_cadence extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_cadence", env);
  endfunction

  function dmg_tb_frame faulty(dmg_tb_set set, error_kind_e kind, int position, int beat);
    dmg_tb_frame one = frame(set, DATA_CODEWORD);
    one.errors.push_back(error(kind, position, beat));
    return one;
  endfunction

  task body();
    dmg_tb_set set;
    int        L;
    int        q;
    env.budget = 150_000;
    start();
    for (int round = 0; round < 3; round++) begin
      if (round == 0) begin
        set = masked(QUARTERS, 5, 2, 16, 20, 4);
      end else begin
        q   = round == 1 ? 2 : 3;
        set = masked(q, 6, 1, 12, 20, 0);
        random_masks(set, 2 * q - 1);
      end
      L = set.L;
      env.configure(set);
      env.took(set);
      env.send(frame(set, DATA_CODEWORD, 0, 1));

      // A beat in the last cycle of position L - 1, next to the following
      // start of frame, and in its first punctured cycle
      env.send(faulty(set, ERR_EXTRA_BEAT, L - 1, set.P - 1));
      env.send(faulty(set, ERR_EXTRA_BEAT, L - 1, set.slot_beats(L - 1)));

      // In the first punctured cycle of position 0, and anywhere after the beats
      env.send(faulty(set, ERR_EXTRA_BEAT, 0, set.slot_beats(0)));
      begin
        int t = pick(1, L - 2);
        env.send(faulty(set, ERR_EXTRA_BEAT, t, pick(set.slot_beats(t), set.P - 1)));
      end

      // A stray beat in the cycle before a start of frame
      env.send(faulty(set, ERR_STRAY_BEFORE, 0, 1));
      env.send(frame(set, DATA_CODEWORD));

      // A sent parity beat missing, and the last beat of the frame missing
      begin
        int t = pick(0, L - 1);
        env.send(faulty(set, ERR_MISSING_BEAT, t, 2 * set.quarters() + pick(0, set.n_sent(t) - 1)));
      end
      env.send(faulty(set, ERR_MISSING_BEAT, L - 1, set.slot_beats(L - 1) - 1));

      // TLAST on the last sent beat of another position, missing, and the
      // last beat moved into a punctured cycle
      env.send(faulty(set, ERR_TLAST_EARLY, L - 2, set.slot_beats(L - 2) - 1));
      env.send(faulty(set, ERR_TLAST_MISSING, L - 1, 0));
      env.send(faulty(set, ERR_LATE_LAST_BEAT, L - 1, pick(set.slot_beats(L - 1), set.P - 1)));

      // A beat early in a tail position
      env.send(faulty(set, ERR_TAIL_EARLY, L - pick(1, set.tails()), pick(0, 2 * set.quarters() - 1)));
      env.send(frame(set, DATA_CODEWORD));
      env.wait_quiet();
      env.check_counters($sformatf("punctured cadence at %s", set.describe()));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_es: puncturing with early stopping, skips against the model
// -----------------------------------------------------------------------------
class dmg_t_pm_es extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_pm_es", env);
  endfunction

  task body();
    dmg_tb_frame sent[$];
    dmg_tb_set   set;
    longint      skips;
    env.budget = 140_000;
    start_es();
    for (int round = 0; round < 4; round++) begin
      set       = new();
      set.W     = round == 3 ? dmg_tb_set::w_most : 6;
      set.I     = 2;
      set.L     = pick(20, 32);
      set.ES    = 1;
      set.set_z(round == 2 ? 3 * QUARTER : M);
      case (round)
        0: set.set_family(4);
        1: set.set_family(pick(1, 3));
        default: dmg_tb_pm_test::random_masks(set, 2 * set.quarters() - 1);
      endcase
      set.P = set.least_p();
      if (set.code() != STATUS_OK) dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
      sent.delete();
      send_set(set, round == 0 ? 3 : 2, round == 1 ? DATA_SATURATED : DATA_CODEWORD, sent);
      settle(sent, $sformatf("early stopping at %s", set.describe()));
    end

    // ES on and off with masks, back to back
    sent.delete();
    set = set.copy();
    for (int k = 0; k < 3; k++) begin
      dmg_tb_set next = set.copy();
      dmg_tb_frame one;
      next.ES = k % 2;
      dmg_tb_pm_test::random_masks(next, next.P - 2 * next.quarters());
      if (sent.size() > 0) env.wait_started(sent[sent.size() - 1]);
      env.configure(next);
      one = frame(next, DATA_CODEWORD);
      env.send(one);
      sent.push_back(one);
      env.took(next);
    end
    settle(sent, "ES and masks changing back to back");

    // Noise-free frames without masks at the reset set close the run. Every
    // later issue of a settled row block away from the frame edges is
    // skipped there (specification 12.4), so a run without a skip fails.
    sent.delete();
    set = es_set(8, 2, 16, pick(20, 32), 1);
    skips = dmg_tb_es_model::skipped(env.scoreboard.model);
    env.configure(set);
    for (int k = 0; k < 2; k++) begin
      dmg_tb_frame one = frame(set, DATA_CODEWORD, 0, k == 0);
      env.send(one);
      sent.push_back(one);
    end
    env.took(set);
    settle(sent, "clean frames without masks", 3);
    skips = dmg_tb_es_model::skipped(env.scoreboard.model) - skips;
    dmg_tb_log::check(skips >= 3, $sformatf("clean frames without masks: %0d issues skipped in the model", skips));
    dmg_tb_log::note($sformatf("%0d issues of punctured frames skipped in the model",
                               dmg_tb_es_model::skipped(env.scoreboard.model) - skips));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_reset: reset in mid-traffic with masks set, an access and a start of
// frame in the first cycle after it
// -----------------------------------------------------------------------------
class dmg_t_pm_reset extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   set     = masked(QUARTERS, 6, 2, 12, 24, 4);
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      cut;
    int          hold;
    env.budget = 12 * dmg_tb_env::cost(shipped, 3);
    start();

    for (int round = 0; round < 3; round++) begin
      env.configure(set);
      env.send(frame(set, DATA_CODEWORD, 0, 1));
      one = frame(set, DATA_CODEWORD);
      env.send(one);
      env.took(set);
      env.wait_started(one);
      env.wait_cycle(one.sof_cycle + pick(1, set.L * set.P - 1));
      hold = pick(1, 4);
      cut  = now() + 1;
      two  = frame(shipped, DATA_CODEWORD);
      two.start_at = cut + hold;
      fork
        env.reset(hold, 0);
        begin
          env.cycles(1);
          env.send(two);
        end

        // Set up in the first cycle after the release, so served
        env.expect_reg(round == 1 ? REG_DEC_ACTIVE_PM : REG_CFG_PM, 0, '1,
                       "masks in the first cycle after reset", cut + hold + 1);
      join
      dmg_tb_log::check(env.apb.last_access == cut + hold + 1,
                        $sformatf("access at cycle %0d, reset released at %0d", env.apb.last_access, cut + hold));
      env.expect_reg(REG_CFG_PM, 0, '1, "CFG_PM after reset");
      expect_applied(shipped, "after reset");
      env.wait_quiet();
      dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                        $sformatf("start of frame at cycle %0d %s, reset released at %0d", two.sof_cycle,
                                  two.fate.name(), cut + hold));
      env.check_counters("reset with masks set");

      // Another Z and masks for the next round
      set = masked(round == 0 ? 3 : 2, 6, 2, 12, 24, 0);
      random_masks(set, 12 - 2 * set.quarters());
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_regs: CFG_PM, DEC_ACTIVE_PM and ENC_ACTIVE_PM, and VERSION
// -----------------------------------------------------------------------------
class dmg_t_pm_regs extends dmg_tb_pm_test;
  function new(dmg_tb_env env);
    super.new("t_pm_regs", env);
  endfunction

  task body();
    dmg_tb_set   set = masked(2, 6, 2, 12, 20, 0);
    dmg_tb_frame one;
    bit [31:0]   value;
    bit [31:0]   held;
    env.budget = 30_000;
    start();

    // Reset values
    env.expect_reg(REG_VERSION, 32'h0000_0107, '1, "VERSION");
    env.expect_reg(REG_CFG_PM, 0, '1, "CFG_PM after reset");
    env.expect_reg(REG_DEC_ACTIVE_PM, 0, '1, "DEC_ACTIVE_PM after reset");
    env.expect_reg(REG_ENC_ACTIVE_PM, 0, '1, "ENC_ACTIVE_PM after reset");

    // Every bit stored and read back
    env.write(REG_CFG_PM, '1);
    env.expect_reg(REG_CFG_PM, '1, '1, "CFG_PM after writing ones");
    for (int k = 0; k < 4; k++) begin
      value = $urandom();
      env.write(REG_CFG_PM, value);
      env.expect_reg(REG_CFG_PM, value, '1, "CFG_PM read back");
    end

    // Byte strobes, each byte alone, none, and three
    held = value;
    for (int lane = 0; lane < 4; lane++) begin
      bit [31:0] data = $urandom();
      env.write(REG_CFG_PM, data, 4'(1 << lane));
      held[8 * lane +: 8] = data[8 * lane +: 8];
      env.expect_reg(REG_CFG_PM, held, '1, $sformatf("CFG_PM after a write of byte %0d", lane));
    end
    env.write(REG_CFG_PM, ~held, 4'b0000);
    env.expect_reg(REG_CFG_PM, held, '1, "CFG_PM after a write without strobes");
    env.write(REG_CFG_PM, 32'h0000_0000, 4'b1011);
    held &= 32'h00FF_0000;
    env.expect_reg(REG_CFG_PM, held, '1, "CFG_PM after a write of bytes 0, 1 and 3");

    // The active masks are read-only
    env.write(REG_DEC_ACTIVE_PM, '1, 4'hF, -1, 1);
    env.write(REG_ENC_ACTIVE_PM, '1, 4'hF, -1, 1);
    env.expect_reg(REG_DEC_ACTIVE_PM, 0, '1, "DEC_ACTIVE_PM after a write");
    env.expect_reg(REG_ENC_ACTIVE_PM, 0, '1, "ENC_ACTIVE_PM after a write");

    // Masks with the ignored bits above 2Q set, applied and taken by a frame
    env.write(REG_CFG_PM, 0);
    env.shadow_pm = 0;
    set.set_masks('hF2, 'h31, 'hA8, 'h54);
    if (set.code() != STATUS_OK) dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    env.configure(set);
    expect_masks(env.applied, "pending masks not yet taken");
    one = frame(set, DATA_CODEWORD, 0, 1);
    env.send(one);
    env.took(set);
    env.wait_quiet();
    expect_masks(set, "masks taken");
    env.expect_reg(REG_CFG_PM, set.masks_word(), '1, "CFG_PM after the take");
    env.expect_reg(REG_ENC_ACTIVE_PM, 0, '1, "ENC_ACTIVE_PM in variant B");
    env.check_counters("masks with ignored bits");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_punct_test(string name, dmg_tb_env env);
  dmg_t_pm_one_beat  one_beat;
  dmg_t_pm_refusals  refusals;
  dmg_t_pm_family    family;
  dmg_t_pm_slot_drop slot_drop;
  dmg_t_pm_change    change;
  dmg_t_pm_cadence   cadence;
  dmg_t_pm_es        es;
  dmg_t_pm_reset     reset;
  dmg_t_pm_regs      regs;
  case (name)
    "t_pm_one_beat":  begin one_beat  = new(env); return one_beat;  end
    "t_pm_refusals":  begin refusals  = new(env); return refusals;  end
    "t_pm_family":    begin family    = new(env); return family;    end
    "t_pm_slot_drop": begin slot_drop = new(env); return slot_drop; end
    "t_pm_change":    begin change    = new(env); return change;    end
    "t_pm_cadence":   begin cadence   = new(env); return cadence;   end
    "t_pm_es":        begin es        = new(env); return es;        end
    "t_pm_reset":     begin reset     = new(env); return reset;     end
    "t_pm_regs":      begin regs      = new(env); return regs;      end
    default:          return make_claim_test(name, env);
  endcase
endfunction
