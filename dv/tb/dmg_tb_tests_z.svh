// =============================================================================
// dmg_tb_tests_z.svh : directed tests of the circulant size Z
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_z_test extends dmg_tb_codec_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // A set of q quarters with the given W, I, P and L, the rest drawn
  function dmg_tb_set sized(int q, int w, int i, int p, int l, table_kind_e kind = TABLE_RANDOM);
    dmg_tb_set set = new();
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.T = pick(1, T_MAX);
    set.J = pick(J_LEAST, DL);
    set.Z = q * QUARTER;
    set.Q = q;
    set.fill(kind);
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    return set;
  endfunction

  // The same grid at another Z, on a table drawn below it
  function dmg_tb_set resized(dmg_tb_set from, int q, table_kind_e kind = TABLE_RANDOM);
    dmg_tb_set set = from.copy();
    set.Z = q * QUARTER;
    set.Q = q;
    set.fill(kind);
    return set;
  endfunction

  // Quarters in an order that steps both up and down
  static function void walk(output int order[$]);
    order = '{4, 1, 3, 2, 4, 2, 1, 3, 1};
  endfunction

  // Latency of every emitted position and the slots from the first start of
  // frame to the last output position
  task expect_latency(dmg_tb_set set, int frames, longint first, string what);
    longint expected = longint'(set.W + 2) * set.P;
    longint slots    = (env.latency.last_first_beat - first) / set.P + 1;
    dmg_tb_log::check(env.latency.emitted == longint'(frames) * set.L,
                      $sformatf("%s: %0d positions emitted, %0d sent", what, env.latency.emitted,
                                longint'(frames) * set.L));
    dmg_tb_log::check(env.latency.latency_min == expected && env.latency.latency_max == expected,
                      $sformatf("%s: latency from %0d to %0d cycles, expected %0d throughout", what,
                                env.latency.latency_min, env.latency.latency_max, expected));
    dmg_tb_log::check(slots == longint'(frames) * set.L + set.W + 2,
                      $sformatf("%s: %0d slots from the first start of frame to the last output position, %0d without a dropped slot",
                                what, slots, longint'(frames) * set.L + set.W + 2));
    $display("%s: W %0d I %0d P %0d L %0d Z %0d, %0d frames, %0d positions, %0d slots, latency min %0d max %0d cycles",
             what, set.W, set.I, set.P, set.L, set.Z, frames, env.latency.emitted, slots,
             env.latency.latency_min, env.latency.latency_max);
  endtask

  // Frames of the given sets back to back on one grid, each set applied
  // while the frame before it is on the line
  task chain(dmg_tb_set sets[$], string what);
    dmg_tb_frame previous;
    foreach (sets[k]) begin
      dmg_tb_frame one;
      if (previous != null) env.wait_started(previous);
      env.configure(sets[k]);
      one = frame(sets[k], k == 0 ? DATA_CODEWORD : env.any_data(), 0, previous == null);
      env.send(one);
      env.took(sets[k]);
      if (previous != null) begin
        wait_scheduled(one);
        dmg_tb_log::check(one.fate == FATE_ACCEPTED &&
                          one.sof_cycle == previous.sof_cycle + longint'(previous.L()) * previous.P(),
                          $sformatf("%s: frame at Z = %0d after Z = %0d starts at cycle %0d (%s), back to back is %0d",
                                    what, sets[k].Z, sets[k - 1].Z, one.sof_cycle, one.fate.name(),
                                    previous.sof_cycle + longint'(previous.L()) * previous.P()));
      end
      previous = one;
    end
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE_L, sets[sets.size() - 1].active_length(), '1, {what, ": DEC_ACTIVE_L"});
    env.check_counters(what);
  endtask

  task wait_scheduled(dmg_tb_frame one);
    while (!one.scheduled && !one.done) env.cycles(1);
  endtask

  // APPLY_DEC, and APPLY_ENC too in variant A, of a shadow set whose first
  // failed rule is code
  task expect_refusal(dmg_tb_set set, int code, string what);
    bit [31:0] data;
    dmg_tb_log::check(set.code() == code,
                      $sformatf("plan: %s: %s refuses with %0d, not %0d", what, set.describe(), set.code(), code));
    env.configure(set, 0);
    env.write(REG_COMMAND, VARIANT_A ? 32'h3 : 32'h1);
    env.dec_code = set.code();
    env.read(REG_STATUS, data);
    env.coverage.cg_code.sample(int'(data[3:0]));
    dmg_tb_log::check(data[3:0] == 4'(code), $sformatf("%s: STATUS 0x%08h, DEC_CODE %0d expected", what, data, code));
    if (VARIANT_A)
      dmg_tb_log::check(data[STATUS_ENC_CODE +: 4] == 4'(code),
                        $sformatf("%s: STATUS 0x%08h, ENC_CODE %0d expected", what, data, code));
    if (code != STATUS_OK) begin
      env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, 1 << EVENT_REFUSED, {what, ": REFUSED"});
      env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
    end else if (VARIANT_A) begin
      codec.driver.applied(set);
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_change: a Z change requested inside a frame takes the next frame
// -----------------------------------------------------------------------------
class dmg_t_z_change extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_change", env);
  endfunction

  task body();
    dmg_tb_set   sets[$];
    dmg_tb_frame one;
    dmg_tb_frame next;
    int          order[$];
    walk(order);
    sets.push_back(sized(order[0], 6, 2, 16, 40));
    for (int k = 1; k < 5; k++) sets.push_back(resized(sets[0], order[k]));
    env.budget = 12 * dmg_tb_env::cost(sets[0], 2) + 5000;
    env.reset();
    env.configure(sets[0]);
    env.send(frame(sets[0], DATA_CODEWORD, 0, 1));
    one = frame(sets[0], DATA_CODEWORD);
    env.send(one);
    env.took(sets[0]);

    // The shadow set and APPLY_DEC land inside frame one, whose Z stays
    for (int k = 1; k < sets.size(); k++) begin
      env.wait_started(one);
      env.wait_cycle(one.sof_cycle + pick(1, 4) * sets[k].P + pick(0, sets[k].P - 1));
      env.configure(sets[k]);
      dmg_tb_log::check(now() < one.sof_cycle + longint'(one.L()) * one.P(),
                        "plan: the APPLY_DEC did not land inside the frame");
      env.expect_reg(REG_DEC_ACTIVE_L, sets[k - 1].active_length(), '1, "Z of the frame in progress");
      next = frame(sets[k], env.any_data());
      env.send(next);
      env.took(sets[k]);
      wait_scheduled(next);
      dmg_tb_log::check(next.fate == FATE_ACCEPTED && next.sof_cycle == one.sof_cycle + longint'(one.L()) * one.P(),
                        $sformatf("frame at Z = %0d starts at cycle %0d, %s", sets[k].Z, next.sof_cycle,
                                  next.fate.name()));
      env.expect_reg(REG_DEC_ACTIVE_L, sets[k].active_length(), '1, "Z taken at the frame boundary",
                     next.sof_cycle + 4);
      one = next;
    end
    env.wait_quiet();
    env.check_counters("Z change inside a frame");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_back_to_back: frames of every Z back to back, up and down, two grids
// -----------------------------------------------------------------------------
class dmg_t_z_back_to_back extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_back_to_back", env);
  endfunction

  task body();
    dmg_tb_set sets[$];
    dmg_tb_set narrow[$];
    int        order[$];
    walk(order);
    sets.push_back(sized(order[0], 5, 2, 16, 36));
    for (int k = 1; k < order.size(); k++) sets.push_back(resized(sets[0], order[k], pick(0, 1) ? TABLE_RANDOM : TABLE_SHIPPED));

    // At P = 12 Z reaches 3M/4 at most
    narrow.push_back(sized(3, 4, 1, 12, 48));
    foreach (order[k]) if (order[k] < 4 && k > 0) narrow.push_back(resized(narrow[0], order[k]));
    env.budget = longint'(sets.size() + narrow.size() + 4) * 48 * 16 + 20_000;
    env.reset();
    chain(sets, "Z back to back at P = 16");
    chain(narrow, "Z back to back at P = 12");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_shifts: shifts 0 and Z-1 at every Z
// -----------------------------------------------------------------------------
class dmg_t_z_shifts extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_shifts", env);
  endfunction

  task body();
    dmg_tb_set set;
    env.budget = 200_000;
    env.reset();
    for (int q = 1; q <= QUARTERS; q++) begin
      set = sized(q, 6, 2, 16, 24, TABLE_ZERO);
      run_set(set, 2);
      set = resized(set, q, TABLE_TOP);
      run_set(set, 2);

      // Both corners mixed, unused entries anywhere below M
      foreach (set.shift[e, j, c])
        set.shift[e][j][c] = set.in_use(e, j) ? (pick(0, 1) ? 0 : set.Z - 1) : pick(0, M - 1);
      set.kind = TABLE_RANDOM;
      run_set(set, 2);
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_tails: tail positions at every Z and both protographs
// -----------------------------------------------------------------------------
class dmg_t_z_tails extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_tails", env);
  endfunction

  task body();
    dmg_tb_set   set;
    dmg_tb_frame one;
    env.budget = 200_000;
    env.reset();
    for (int q = 1; q <= QUARTERS; q++) begin
      for (int j = J_LEAST; j <= DL; j++) begin
        set   = sized(q, 5, 2, 4 * q + pick(0, 6) < 16 ? 16 : 4 * q + pick(0, 6), 16);
        set.J = j;
        set.fill(TABLE_RANDOM);
        env.configure(set);
        env.send(frame(set, DATA_SATURATED, 0, !set.same_grid(env.applied)));

        // A missing parity beat of a tail position, and a tail beat moved
        // before cycle 2Q
        one = frame(set, DATA_CODEWORD);
        one.errors.push_back(error(ERR_MISSING_BEAT, set.L - pick(1, set.tails()), pick(2 * q, 4 * q - 1)));
        env.send(one);
        one = frame(set, DATA_CODEWORD);
        one.errors.push_back(error(ERR_TAIL_EARLY, set.L - pick(1, set.tails()), pick(0, 2 * q - 1)));
        env.send(one);
        env.send(frame(set, env.any_data()));
        env.took(set);
        env.wait_quiet();
        env.check_counters($sformatf("tails at Z = %0d, J = %0d", set.Z, j));
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_target: back-to-back frames at a given Q, W, I and P, exact latency
// and no slot dropped
// -----------------------------------------------------------------------------
class dmg_t_z_target extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_target", env);
  endfunction

  task body();
    int        frames = plusarg("FRAMES", 4);
    dmg_tb_set set    = new();
    longint    first;
    set.W = plusarg("W", 8);
    set.I = plusarg("I", 1);
    set.P = plusarg("P", 8);
    set.L = plusarg("L", 64);
    set.set_z(plusarg("Q", 2) * QUARTER);
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("target set %s does not fit (code %0d)", set.describe(), set.code()));
    env.budget = dmg_tb_env::cost(set, frames) + 3000;
    env.reset();
    env.configure(set);
    for (int k = 0; k < frames; k++)
      env.send(frame(set, env.stimulus.has_noise() ? DATA_NOISY : DATA_CODEWORD, 0, k == 0));
    env.took(set);
    env.wait_quiet();
    first = env.line.send_next - longint'(frames) * set.L * set.P;
    expect_latency(set, frames, first, "Z target");
    dmg_tb_log::check(env.line.recon_expected == 0 && env.latency.lost == 0, "a frame was dropped in the plan");
    env.check_counters("Z target");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_codes: APPLY status codes of Z, the shifts and the beat rule
// -----------------------------------------------------------------------------
class dmg_t_z_codes extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_codes", env);
  endfunction

  task body();
    dmg_tb_set   bad;
    dmg_tb_set   good;
    dmg_tb_frame one;
    int          e;
    int          j;
    int          values[6] = '{0, 1, QUARTER - 1, QUARTER + 1, M + QUARTER, 2 * M - 1};
    env.budget = 60_000;
    env.reset();
    if (VARIANT_A) codec.driver.background = 0;

    // Z off the quarters of M
    foreach (values[k]) begin
      if (values[k] % QUARTER == 0 && values[k] >= QUARTER && values[k] <= M) continue;
      bad = env.applied.copy();
      bad.Z = values[k];
      expect_refusal(bad, STATUS_Z_RANGE, $sformatf("Z = %0d", values[k]));
    end

    // An entry in use at Z, then an unused entry above Z
    for (int q = 1; q < QUARTERS; q++) begin
      bad = sized(q, 6, 2, 16, 20);
      e   = pick(0, bad.T - 1);
      j   = pick(0, bad.J - 1);
      bad.shift[e][j][pick(0, 1)] = pick(bad.Z, M - 1);
      expect_refusal(bad, STATUS_SHIFT_RANGE, $sformatf("entry S[%0d][%0d] at Z = %0d", e, j, bad.Z));
    end
    good = sized(pick(1, 3), 6, 2, 16, 20);
    if (good.T < T_MAX) good.shift[pick(good.T, T_MAX - 1)][pick(0, DL - 1)][pick(0, 1)] = pick(good.Z, M - 1);
    if (good.J < DL) good.shift[pick(0, good.T - 1)][DL - 1][pick(0, 1)] = pick(good.Z, M - 1);
    if (good.T == T_MAX && good.J == DL) begin
      good.J = J_LEAST;
      good.shift[0][DL - 1][1] = M - 1;
    end
    expect_refusal(good, STATUS_OK, "unused entries above Z");

    // The beat rule 4Q <= P, and the range of P from 8
    bad = sized(1, 4, 1, 8, 20);
    bad.set_z(M);
    bad.P = 15;
    expect_refusal(bad, STATUS_FIT_BEATS, "Z = M at P = 15");
    bad.set_z(3 * QUARTER);
    bad.P = 11;
    expect_refusal(bad, STATUS_FIT_BEATS, "Z = 3M/4 at P = 11");
    bad.set_z(2 * QUARTER);
    bad.P = 7;
    expect_refusal(bad, STATUS_P_RANGE, "P = 7");

    // First failed rule: J before Z, Z before the shifts, the shifts before the beats
    bad = sized(2, 4, 1, 8, 20);
    bad.J = 5;
    bad.Z = QUARTER + 1;
    expect_refusal(bad, STATUS_J_RANGE, "J and Z");
    bad = sized(2, 4, 1, 8, 20);
    bad.Z = 0;
    expect_refusal(bad, STATUS_Z_RANGE, "Z and the shifts");
    bad = sized(1, 4, 1, 8, 20);
    bad.shift[0][0][0] = QUARTER;
    bad.P = 3;
    expect_refusal(bad, STATUS_P_RANGE, "P before the shifts");
    bad.P = 8;
    bad.Z = QUARTER;
    bad.Q = 1;
    expect_refusal(bad, STATUS_SHIFT_RANGE, "the shifts at P = 8");

    // P = 8 accepted at Z = M/4, then decoded with the unused entries above Z
    bad = sized(1, 4, 1, 8, 20);
    expect_refusal(bad, STATUS_OK, "P = 8 at Z = M/4");
    expect_refusal(good, STATUS_OK, "unused entries above Z again");
    env.expect_status(STATUS_OK, 1, "pending set");
    one = frame(good, DATA_CODEWORD, 0, 1);
    env.send(one);
    env.send(frame(good, env.any_data()));
    env.took(good);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, good.active_word(), '1, "set with unused entries above Z");
    env.expect_reg(REG_DEC_ACTIVE_L, good.active_length(), '1, "Z with unused entries above it");
    env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_DEC_TAKE, 1 << EVENT_DEC_TAKE, "DEC_TAKE");
    env.write(REG_IRQ_STATUS, '1);
    env.check_counters("APPLY codes of Z");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_cadence: cadence errors at Z below M
// -----------------------------------------------------------------------------
class dmg_t_z_cadence extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_cadence", env);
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
    env.reset();
    for (int round = 0; round < 3; round++) begin
      q   = round + 1;
      set = sized(q, 5, 2, 4 * q + pick(2, 8) < 13 ? 13 : 4 * q + pick(2, 8), 20);
      L   = set.L;
      env.configure(set);
      env.took(set);
      env.send(frame(set, DATA_CODEWORD, 0, 1));

      // A beat at cycle 4Q, past the last beat of the position
      env.send(faulty(set, ERR_EXTRA_BEAT, pick(0, L - 1), 4 * q));
      env.send(faulty(set, ERR_EXTRA_BEAT, pick(0, L - 1), pick(4 * q, set.P - 1)));

      // A beat at cycle 2Q - 1 of a tail position, and earlier
      env.send(faulty(set, ERR_TAIL_EARLY, L - pick(1, set.tails()), 2 * q - 1));
      env.send(faulty(set, ERR_TAIL_EARLY, L - pick(1, set.tails()), pick(0, 2 * q - 1)));

      // TLAST misplaced: on beat 4Q - 1 of another position, inside a
      // position, and missing on beat 4Q - 1 of position L - 1
      env.send(faulty(set, ERR_TLAST_EARLY, pick(0, L - 2), 4 * q - 1));
      env.send(faulty(set, ERR_TLAST_EARLY, L - 1, pick(2 * q, 4 * q - 2)));
      env.send(faulty(set, ERR_TLAST_MISSING, L - 1, 4 * q - 1));

      // The last beat one slot cycle late, at cycle 4Q
      env.send(faulty(set, ERR_LATE_LAST_BEAT, L - 1, 4 * q));

      // Missing beats, the last of a position among them
      env.send(faulty(set, ERR_MISSING_BEAT, pick(1, L - set.tails() - 1), 4 * q - 1));
      env.send(faulty(set, ERR_MISSING_BEAT, 0, pick(1, 4 * q - 1)));
      env.send(frame(set, DATA_CODEWORD));
      env.wait_quiet();
      env.check_counters($sformatf("cadence at Z = %0d", set.Z));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_reset: reset in mid-traffic at Z below M, accesses and a start of
// frame in the first cycle after it
// -----------------------------------------------------------------------------
class dmg_t_z_reset extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   set     = sized(pick(1, 3), 6, 2, 16, 24);
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      cut;
    int          hold;
    env.budget = 10 * dmg_tb_env::cost(shipped, 3);
    env.reset();

    for (int round = 0; round < 2; round++) begin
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
        env.expect_reg(REG_CFG_Z, M, '1, "CFG_Z in the first cycle after reset", cut + hold + 1);
      join
      dmg_tb_log::check(env.apb.last_access == cut + hold + 1,
                        $sformatf("access at cycle %0d, reset released at %0d", env.apb.last_access, cut + hold));
      env.expect_reg(REG_DEC_ACTIVE_L, shipped.active_length(), '1, "DEC_ACTIVE_L after reset");
      env.wait_quiet();
      dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                        $sformatf("start of frame at cycle %0d %s, reset released at %0d", two.sof_cycle,
                                  two.fate.name(), cut + hold));
      env.check_counters("reset at Z below M");
      set = resized(set, round == 0 ? pick(1, 2) : 3);
    end

    // On variant A, one whole frame of the background encoder traffic for the H check
    if (env.codec != null) begin
      longint checked = env.codec.coded.frames_checked;
      while (env.codec.coded.frames_checked == checked) env.cycles(1);
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_codec_change: variant A, encoder frames of every Z back to back,
// looped into the decoder with SYNC_SET
// -----------------------------------------------------------------------------
class dmg_t_z_codec_change extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_codec_change", env);
  endfunction

  task body();
    dmg_tb_set        sets[$];
    dmg_tb_info_frame marked;
    int               order[$];
    longint           compared;
    int               sent = 0;
    if (!variant_a_build()) return;
    walk(order);
    sets.push_back(sized(order[0], 6, 2, 16, 40));
    for (int k = 1; k < 6; k++) sets.push_back(resized(sets[0], order[k]));
    env.budget = first_frame(env.applied) + longint'(sets.size() * 2 + ENC_SLOTS + 5) * 40 * 16 + 20_000;
    start_codec();
    env.write(REG_CTRL, 32'h7);
    codec.coded.loop = 1;
    compared = codec.hard.frames_compared;

    // The shadow set is written ahead, so only COMMAND lands at the boundary
    foreach (sets[s]) begin
      if (marked != null)
        while (marked.sof < 0 || now() < marked.sof + 4) begin
          if (marked.lost) break;
          env.cycles(1);
        end
      env.configure(sets[s], 0);
      if (s == 0) wait_boundary();
      else wait_inside();
      env.write(REG_COMMAND, 32'h3);
      codec.driver.applied(sets[s]);
      env.took(sets[s]);
      for (int n = 0; n < 2; n++) begin
        dmg_tb_info_frame one = info_frame(sets[s], n == 0 ? INFO_WALKING : INFO_RANDOM, pick(0, M - 1), 10);
        one.lead_most = 0;
        if (n == 0) marked = one;
        codec.driver.send(one);
      end
      sent += 2;
    end
    wait_loop("Z changes through the encoder");
    expect_encoder(sets[sets.size() - 1], "Z changes through the encoder");
    dmg_tb_log::check(codec.hard.frames_compared - compared == sent,
                      $sformatf("%0d looped frames decoded, %0d sent", codec.hard.frames_compared - compared, sent));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_codec_tlast: variant A, late beats and TLAST errors under the cutoff
// of cycle P - 2 two slots ahead, at Z below M
// -----------------------------------------------------------------------------
class dmg_t_z_codec_tlast extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_codec_tlast", env);
  endfunction

  task body();
    dmg_tb_set        set;
    dmg_tb_info_frame one;
    int               last_position;
    int               period;
    if (!variant_a_build()) return;
    env.budget = first_frame(env.applied) + 3 * 12 * 32 * 24 + 30_000;
    start_codec();
    codec.coded.loop = 1;
    for (int q = 1; q < QUARTERS; q++) begin
      period = 4 * q + pick(2, 10);
      set = sized(q, 5, 2, period < 12 ? 12 : period, 32);
      apply_encoder(set, 1);
      last_position = set.L - set.tails() - 1;

      // Late beats: in position 1, whose cutoff falls before its frame's
      // start, inside the frame and in the last position
      one = info_frame(set);
      one.late_position = 1;
      one.late_beat     = pick(0, q - 1);
      codec.driver.send(one);
      one = info_frame(set, INFO_WALKING, 3);
      one.late_position = pick(2, last_position - 1);
      one.late_beat     = pick(0, q - 1);
      codec.driver.send(one);
      one = info_frame(set);
      one.late_position = last_position;
      one.late_beat     = q - 1;
      codec.driver.send(one);

      // Early TLAST, on beat 0 of position 0 too, and on a late beat
      one = info_frame(set);
      one.early_position = pick(1, last_position - 1);
      one.early_beat     = pick(0, q - 1);
      codec.driver.send(one);
      one = info_frame(set, INFO_WALKING, 5);
      one.early_position = 0;
      one.early_beat     = 0;
      codec.driver.send(one);
      one = info_frame(set);
      one.late_position  = pick(1, last_position - 1);
      one.late_beat      = 0;
      one.early_position = one.late_position;
      one.early_beat     = 0;
      codec.driver.send(one);

      // TLAST missing on beat Q - 1 of position L - J
      one = info_frame(set);
      one.extra_beats = pick(1, 4 * q);
      codec.driver.send(one);
      codec.driver.send(info_frame(set, INFO_WALKING, 7));
      wait_loop($sformatf("late beats and TLAST at Z = %0d", set.Z));
      expect_encoder(set, $sformatf("late beats and TLAST at Z = %0d", set.Z));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_z_test(string name, dmg_tb_env env);
  dmg_t_z_change       change;
  dmg_t_z_back_to_back back_to_back;
  dmg_t_z_shifts       shifts;
  dmg_t_z_tails        tails;
  dmg_t_z_target       target;
  dmg_t_z_codes        codes;
  dmg_t_z_cadence      cadence;
  dmg_t_z_reset        reset;
  dmg_t_z_codec_change codec_change;
  dmg_t_z_codec_tlast  codec_tlast;
  case (name)
    "t_z_change":       begin change       = new(env); return change;       end
    "t_z_back_to_back": begin back_to_back = new(env); return back_to_back; end
    "t_z_shifts":       begin shifts       = new(env); return shifts;       end
    "t_z_tails":        begin tails        = new(env); return tails;        end
    "t_z_target":       begin target       = new(env); return target;       end
    "t_z_codes":        begin codes        = new(env); return codes;        end
    "t_z_cadence":      begin cadence      = new(env); return cadence;      end
    "t_z_reset":        begin reset        = new(env); return reset;        end
    "t_z_codec_change": begin codec_change = new(env); return codec_change; end
    "t_z_codec_tlast":  begin codec_tlast  = new(env); return codec_tlast;  end
    default:            return make_mutants_z_test(name, env);
  endcase
endfunction
