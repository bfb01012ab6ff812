// =============================================================================
// dmg_tb_tests.svh : top-level tests selected by +TEST
// =============================================================================

// -----------------------------------------------------------------------------
// Base test
// -----------------------------------------------------------------------------
virtual class dmg_tb_test;
  string     name;
  dmg_tb_env env;

  function new(string name, dmg_tb_env env);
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
    if (!dmg_tb_log::abort) env.finish();
  endtask

  static function int plusarg(string key, int fallback);
    int value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function dmg_tb_set draw(int p_most = 40, int l_most = 40);
    dmg_tb_set set = new();
    if (!set.randomize() with { P <= p_most; L <= l_most; })
      dmg_tb_log::fail($sformatf("no fitting set with P <= %0d and L <= %0d", p_most, l_most));
    return set;
  endfunction

  // With +ESRANDOM=1 one set of a run, picked at random, takes ES = 1 and
  // the others draw it, so that every run holds a set that can skip. The
  // index is -1 without the plusarg, and no draw is then made. The loopback
  // tests call it too.
  static function int es_carrier(int count);
    return plusarg("ESRANDOM", 0) != 0 ? pick(0, count - 1) : -1;
  endfunction

  // A set with given W, I and P, the rest drawn
  function dmg_tb_set fixed(int w, int i, int p, int l, table_kind_e kind = TABLE_RANDOM);
    dmg_tb_set set = new();
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.T = pick(1, T_MAX);
    set.fill(kind);
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    return set;
  endfunction

  function dmg_tb_frame frame(dmg_tb_set set, data_kind_e data = DATA_CODEWORD, int gap_slots = 0,
                              bit after_idle = 0);
    dmg_tb_frame one = env.make_frame(set, data);
    one.gap_slots  = gap_slots;
    one.after_idle = after_idle;
    return one;
  endfunction

  static function dmg_tb_error error(error_kind_e kind, int position, int beat);
    dmg_tb_error one = new(kind, position, beat);
    return one;
  endfunction

  // Frames of one set after a change: the first waits for idle when W or P moves
  task run_set(dmg_tb_set set, int count, bit quiet = 1);
    dmg_tb_frame one;
    bit          new_grid = !set.same_grid(env.applied);
    env.configure(set);
    for (int k = 0; k < count; k++) begin
      one = frame(set, k == 0 ? DATA_CODEWORD : env.any_data(), 0, k == 0 && new_grid);
      env.send(one);
    end
    env.took(set);
    if (quiet) begin
      env.wait_quiet();
      env.check_counters(set.describe());
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t1_smoke: T = 1 on the reset set otherwise, two frames
// -----------------------------------------------------------------------------
class dmg_t1_smoke extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t1_smoke", env);
  endfunction

  task body();
    dmg_tb_set set = new();
    set.T = 1;
    env.budget = dmg_tb_env::cost(set, 2) + 1500;
    env.reset();
    env.configure(set);
    env.send(frame(set, DATA_CODEWORD));
    env.send(frame(set, env.stimulus.has_noise() ? DATA_NOISY : DATA_CODEWORD));
    env.took(set);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, set.active_word(), ACTIVE_MASK, "applied set");
    env.expect_reg(REG_DEC_ACTIVE_L, set.active_length(), 32'h0000_03FF, "applied length");
    env.check_counters("smoke");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_all_t: T = 1 to 4 on random tables
// -----------------------------------------------------------------------------
class dmg_t_all_t extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_all_t", env);
  endfunction

  task body();
    dmg_tb_set   sets[4];
    dmg_tb_frame last;
    env.budget = 3000;
    foreach (sets[k]) begin
      sets[k]           = new();
      sets[k].draw_kind = 0;
      sets[k].kind      = TABLE_RANDOM;
      if (!sets[k].randomize() with { T == k + 1; P <= 40; L <= 32; })
        dmg_tb_log::fail("no set drawn");
      env.budget += dmg_tb_env::cost(sets[k], 2) + longint'(sets[k].W + 4) * sets[k].P;
    end
    env.reset();
    foreach (sets[k]) begin
      bit new_grid = !sets[k].same_grid(env.applied);
      if (last != null) env.wait_started(last);
      env.configure(sets[k]);
      for (int n = 0; n < 2; n++) begin
        last = frame(sets[k], n == 0 ? DATA_CODEWORD : env.any_data(), n == 0 ? pick(0, 2) : 0,
                     n == 0 && new_grid);
        env.send(last);
      end
      env.took(sets[k]);
    end
    env.wait_quiet();
    env.check_counters("all T");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_random: random fitting sets, noisy frames, gaps and set changes
// -----------------------------------------------------------------------------
class dmg_t_random extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_random", env);
  endfunction

  task body();
    int          count = plusarg("SETS", 4);
    int          masked = 0;
    int          carrier;
    dmg_tb_frame last;
    if (!env.stimulus.has_noise()) dmg_tb_log::fail("t_random needs channel cases, +CASES=file[,file]");
    env.budget = 2000;
    env.reset();
    env.capability();
    carrier = es_carrier(count);
    for (int s = 0; s < count; s++) begin
      dmg_tb_set set      = pick(0, 5) == 0 ? draw(255, 20) : draw(64, 48);
      bit        new_grid = !set.same_grid(env.applied);
      int        frames   = pick(1, 3);
      if (s == carrier) set.ES = 1;
      masked += set.punctured();
      env.budget += dmg_tb_env::cost(set, frames) + longint'(env.applied.W + 4) * env.applied.P +
                    longint'(frames) * 4 * set.P;
      if (last != null) env.wait_started(last);
      env.configure(set);
      for (int n = 0; n < frames; n++) begin
        int draw_gap = pick(0, 9);
        last = frame(set, env.any_data());
        last.new_set = $urandom_range(1);
        if (s == carrier && n == 0) begin
          // Random data or noise may settle no row block, and a start of
          // frame before idle may be dropped, so the carrier's first frame is
          // a codeword that starts once the decoder is idle
          last.data       = DATA_CODEWORD;
          last.after_idle = 1;
        end else if (n == 0 && new_grid) begin
          // A start of frame before idle loses a frame to the W or P change
          last.after_idle = draw_gap < 6;
          last.gap_slots  = last.after_idle ? 0 : pick(0, 2);
        end else if (draw_gap < 5) begin
          last.gap_slots = 0;
        end else if (draw_gap < 8) begin
          last.gap_slots = pick(1, 3);
        end else begin
          last.after_idle = 1;
        end
        if (last.after_idle) last.shift = pick(0, set.P - 1);
        env.send(last);
      end
      env.took(set);
    end
    env.wait_quiet();
    env.check_counters("random");
    if (dmg_tb_set::pm_random)
      dmg_tb_log::check(masked > 0, $sformatf("+PMRANDOM=1 drew no punctured set of %0d", count));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_target: frames back to back at L = 64, the reset set unless +W, +I or +P
// -----------------------------------------------------------------------------
class dmg_t_target extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_target", env);
  endfunction

  task body();
    int        frames = plusarg("FRAMES", 64);
    dmg_tb_set set    = new();
    longint    first;
    longint    expected;
    longint    slots;
    env.reset();
    env.capability();
    set.W = plusarg("W", set.W);
    set.I = plusarg("I", set.I);
    set.P = plusarg("P", set.P);
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("target set %s does not fit", set.describe()));
    env.budget = dmg_tb_env::cost(set, frames) + 1500;
    env.configure(set);
    for (int k = 0; k < frames; k++)
      env.send(frame(set, env.stimulus.has_noise() ? DATA_NOISY : DATA_CODEWORD));
    env.took(set);
    env.wait_quiet();

    expected = longint'(set.W + 2) * set.P;
    dmg_tb_log::check(env.latency.emitted == longint'(frames) * set.L,
                      $sformatf("%0d positions emitted, %0d sent", env.latency.emitted,
                                longint'(frames) * set.L));
    dmg_tb_log::check(env.latency.latency_min == expected && env.latency.latency_max == expected,
                      $sformatf("latency from %0d to %0d cycles, expected %0d throughout",
                                env.latency.latency_min, env.latency.latency_max, expected));
    first = env.line.send_next - longint'(frames) * set.L * set.P;
    // The last position is a tail, and its first beat is due at cycle 8 of its
    // slot, which the division drops
    slots = (env.latency.last_first_beat - first) / set.P + 1;
    dmg_tb_log::check(slots == longint'(frames) * set.L + set.W + 2,
                      $sformatf("%0d slots from the first start of frame to the last output position, %0d without a dropped slot",
                                slots, longint'(frames) * set.L + set.W + 2));
    $display("target: W %0d I %0d P %0d L %0d, %0d frames, %0d positions, %0d slots from the first start of frame to the last output position, latency min %0d max %0d cycles",
             set.W, set.I, set.P, set.L, frames, env.latency.emitted, slots,
             env.latency.latency_min, env.latency.latency_max);
    env.check_counters("target");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_corners: table, data and set corners
// -----------------------------------------------------------------------------
class dmg_t_corners extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_corners", env);
  endfunction

  task body();
    dmg_tb_set   set;
    dmg_tb_set   next;
    dmg_tb_frame one;
    env.budget = 60_000;
    env.reset();
    env.capability();

    // Shift corners with saturated and zero channel values, L = 16 for the first
    // row blocks and the tails
    set = draw(32, 16);
    set.L = 16;
    set.fill(TABLE_ZERO);
    env.configure(set);
    env.send(frame(set, DATA_CODEWORD, 0, !set.same_grid(env.applied)));
    env.send(frame(set, DATA_SATURATED));
    env.took(set);
    env.wait_quiet();

    set = draw(32, 24);
    set.fill(TABLE_TOP);
    run_set(set, 2, 0);
    one = frame(set, DATA_ZERO);
    env.send(one);
    env.wait_quiet();

    set = draw(32, 24);
    set.fill(TABLE_EQUAL);
    env.configure(set);
    env.send(frame(set, DATA_SATURATED, 0, 1));
    env.send(frame(set, DATA_RANDOM));
    env.took(set);
    env.wait_quiet();
    env.check_counters("shift corners");

    // W = 4 with I = 1, and the largest L
    set = fixed(4, 1, 16, 24);
    run_set(set, 2);
    set = fixed(4, 1, 16, 512);
    run_set(set, 1);

    // L = 16 with W = 8: each start of frame meets the last frame in the window
    set = fixed(8, 2, 16, 16);
    run_set(set, 3);

    // Tightest fit at I = 8, and the most issues per row block at W = 8 with I = 8
    set = fixed(5, 8, 41, 20);
    run_set(set, 2);
    set = fixed(8, 8, 64, 20);
    run_set(set, 2);

    // P = 16 then P = 17 back to back: one frame lost to the change
    set  = fixed(6, 2, 16, 24, TABLE_SHIPPED);
    next = set.copy();
    next.P = 17;
    env.configure(set);
    env.send(frame(set, DATA_CODEWORD, 0, 1));
    one = frame(set, DATA_CODEWORD);
    env.send(one);
    env.took(set);
    env.wait_started(one);
    env.configure(next);
    env.send(frame(next, DATA_CODEWORD));
    env.send(frame(next, DATA_CODEWORD));
    env.took(next);
    env.wait_quiet();
    dmg_tb_log::check(env.line.recon_expected == 1,
                      $sformatf("the P change lost %0d frames in the plan, one expected",
                                env.line.recon_expected));
    env.check_counters("P = 16 then 17");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_cadence: every kind of cadence error
// -----------------------------------------------------------------------------
class dmg_t_cadence extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_cadence", env);
  endfunction

  function dmg_tb_frame faulty(dmg_tb_set set, error_kind_e kind, int position, int beat,
                               int gap_slots = 0);
    dmg_tb_frame one = frame(set, DATA_CODEWORD, gap_slots);
    one.errors.push_back(error(kind, position, beat));
    return one;
  endfunction

  task body();
    dmg_tb_set   set  = fixed(5, 2, 24, 20);
    dmg_tb_set   tight;
    dmg_tb_frame one;
    int          L    = set.L;
    env.budget = 40 * dmg_tb_env::cost(set, 1) + 20_000;
    env.reset();
    env.configure(set);
    env.took(set);

    // One error per frame, frames back to back
    env.send(frame(set, DATA_CODEWORD, 0, 1));
    env.send(faulty(set, ERR_MISSING_BEAT, pick(1, L - set.tails() - 1), pick(0, 15)));
    env.send(faulty(set, ERR_MISSING_BEAT, 0, pick(1, 15)));
    env.send(faulty(set, ERR_MISSING_BEAT, L - 1, pick(8, 15)));
    env.send(faulty(set, ERR_EXTRA_BEAT, pick(0, L - 1), pick(16, 23)));
    env.send(faulty(set, ERR_TAIL_EARLY, L - pick(1, set.tails()), pick(0, 7)));
    env.send(faulty(set, ERR_SOF_INSIDE, pick(1, L - set.tails() - 1), pick(0, 15)));
    env.send(faulty(set, ERR_SOF_INSIDE, 0, pick(1, 15)));
    env.send(faulty(set, ERR_TLAST_EARLY, pick(0, L - 2), pick(8, 15)));
    env.send(faulty(set, ERR_TLAST_MISSING, L - 1, 15));

    // Beats outside their slot next to a frame boundary: the last beat one
    // cycle late, and a stray beat in the cycle before a start of frame
    env.send(faulty(set, ERR_LATE_LAST_BEAT, L - 1, pick(16, 20)));
    env.send(faulty(set, ERR_STRAY_BEFORE, 0, 1));
    env.send(faulty(set, ERR_STRAY_BEFORE, 0, set.P + pick(0, 7), 2));
    env.send(frame(set, DATA_CODEWORD));

    // A frame without its start of frame, then one off the grid, each while
    // the decoder is busy
    env.send(faulty(set, ERR_MISSING_SOF, 0, 0));
    env.send(frame(set, DATA_CODEWORD));
    one = frame(set, DATA_CODEWORD);
    one.shift = pick(1, set.P - 1);
    one.errors.push_back(error(ERR_SOF_OFF_GRID, 0, one.shift));
    env.send(one);
    env.send(frame(set, DATA_CODEWORD));

    // Beats while idle are ignored and not counted
    one = frame(set, DATA_CODEWORD, 0, 1);
    one.shift = 12;
    one.errors.push_back(error(ERR_STRAY_BEFORE, 0, pick(1, 10)));
    env.send(one);
    env.wait_quiet();
    env.check_counters("cadence at P = 24");

    // At P = 16 the late last beat falls into the next slot, which holds no frame
    tight = fixed(5, 2, 16, 20);
    env.configure(tight);
    env.took(tight);
    env.send(frame(tight, DATA_CODEWORD, 0, 1));
    env.send(faulty(tight, ERR_LATE_LAST_BEAT, L - 1, 16));
    env.send(faulty(tight, ERR_TAIL_EARLY, L - 1, pick(0, 7), 1));
    env.send(frame(tight, DATA_CODEWORD, 0));
    env.wait_quiet();
    env.check_counters("cadence at P = 16");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_reconfig: APPLY in mid-frame, at the start of frame, SYNC_SET
// -----------------------------------------------------------------------------
class dmg_t_reconfig extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_reconfig", env);
  endfunction

  // Two frames on the running set; APPLY of the new set lands inside the
  // second; two frames on the new set follow with the given gap
  task change(dmg_tb_set from, dmg_tb_set to, int gap_slots, string what);
    dmg_tb_frame carrier;
    longint      cycle;
    longint      drops = env.line.recon_expected;
    bit          moves = !to.same_grid(from);
    env.send(frame(from, DATA_CODEWORD, 0, !from.same_grid(env.applied)));
    carrier = frame(from, env.any_data());
    env.send(carrier);
    env.took(from);
    env.configure(to, 0);
    env.wait_started(carrier);
    cycle = carrier.sof_cycle + pick(1, from.L * from.P - 8);
    if (cycle > now() + 2) env.apply_dec(cycle);
    else env.apply_dec();
    env.send(frame(to, env.any_data(), gap_slots));
    env.send(frame(to, DATA_CODEWORD));
    env.took(to);
    env.wait_quiet();
    dmg_tb_log::check(env.line.recon_expected - drops == (moves ? 1 : 0),
                      $sformatf("%s: %0d frames lost in the plan, expected %0d", what,
                                env.line.recon_expected - drops, moves ? 1 : 0));
    env.check_counters(what);
  endtask

  task body();
    dmg_tb_set   base = fixed(5, 2, 20, 24);
    dmg_tb_set   next;
    dmg_tb_frame first;
    dmg_tb_frame second;
    longint      start;
    env.budget = 200_000;
    env.reset();
    env.configure(base);

    // One field at a time, gap-free and with a gap
    for (int gap = 0; gap <= 2; gap += 2) begin
      next = base.copy();
      next.fill(TABLE_RANDOM);
      change(base, next, gap, $sformatf("table only, gap %0d", gap));
      base = next;

      next = base.copy();
      next.I = base.I == 1 ? 2 : 1;
      change(base, next, gap, $sformatf("I only, gap %0d", gap));
      base = next;

      next = base.copy();
      next.W = base.W == 5 ? 4 : 5;
      change(base, next, gap, $sformatf("W only, gap %0d", gap));
      base = next;

      next = base.copy();
      next.P = base.P == 20 ? 22 : 20;
      change(base, next, gap, $sformatf("P only, gap %0d", gap));
      base = next;
    end

    // APPLY in the cycle of the start of frame: that frame takes the set
    next = base.copy();
    next.I = base.I == 1 ? 2 : 1;
    next.fill(TABLE_RANDOM);
    first = frame(base, DATA_CODEWORD);
    env.send(first);
    env.configure(next, 0);
    env.wait_started(first);
    start = first.sof_cycle + longint'(base.L) * base.P;
    env.send(frame(next, DATA_CODEWORD));
    env.apply_dec(start);
    env.took(next);
    env.expect_reg(REG_DEC_ACTIVE, next.active_word(), '1, "set taken by the start of frame of the APPLY cycle",
                   start + 2 * base.P);
    base = next;

    // APPLY one cycle after the start of frame: the next frame takes it
    next = base.copy();
    next.I = base.I == 1 ? 2 : 1;
    next.fill(TABLE_RANDOM);
    env.configure(next, 0);
    env.wait_sent();
    second = frame(base, DATA_CODEWORD, 0, 1);
    second.shift = 40;
    env.send(second);
    env.send(frame(next, DATA_CODEWORD));
    while (!second.scheduled) env.cycles(1);
    if (second.sof_cycle + 1 <= now() + 1)
      dmg_tb_log::fail("start of frame passed before the APPLY could be placed");
    env.apply_dec(second.sof_cycle + 1);
    env.expect_reg(REG_DEC_ACTIVE, base.active_word(), '1, "set kept by the start of frame before the APPLY",
                   second.sof_cycle + 2 * base.P);
    env.expect_status(STATUS_OK, 1, "set pending after an APPLY behind the start of frame");
    env.took(next);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, next.active_word(), '1, "set taken by the following frame");
    env.check_counters("APPLY at the start of frame");
    base = next;

    // SYNC_SET: only a start of frame with the new-set bit takes the set
    env.write(REG_CTRL, 32'h7);
    next = base.copy();
    next.fill(TABLE_RANDOM);
    env.configure(next);
    env.send(frame(base, DATA_CODEWORD, 1));
    first = frame(next, DATA_CODEWORD);
    first.new_set = 1;
    env.send(first);
    env.send(frame(next, DATA_CODEWORD));
    env.took(next);
    env.wait_quiet();
    base = next;

    // SYNC_SET with a W change, the new-set frame sent once the decoder is idle
    next = base.copy();
    next.W = base.W == 4 ? 6 : 4;
    env.configure(next);
    first = frame(next, DATA_CODEWORD, 0, 1);
    first.new_set = 1;
    env.send(first);
    env.took(next);
    env.wait_quiet();
    env.write(REG_CTRL, 32'h3);
    env.check_counters("SYNC_SET");
    base = next;

    // APPLY while a set is pending replaces it
    next = base.copy();
    next.fill(TABLE_RANDOM);
    env.configure(next);
    next = base.copy();
    next.I = base.I == 1 ? 2 : 1;
    next.fill(TABLE_RANDOM);
    env.configure(next);
    env.send(frame(next, DATA_CODEWORD));
    env.took(next);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, next.active_word(), ACTIVE_MASK, "replaced pending set");
    env.check_counters("APPLY while pending");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_reset: reset in mid-traffic, then an access and a start of frame at once
// -----------------------------------------------------------------------------
class dmg_t_reset extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   other   = fixed(4, 1, 18, 20);
    dmg_tb_frame one;
    dmg_tb_frame two;
    bit [31:0]   data;
    longint      cut;
    int          hold;
    env.budget = 6 * dmg_tb_env::cost(shipped, 3) + 6 * dmg_tb_env::cost(other, 3);
    env.reset();

    // Mid-traffic at the reset-value set, the line carrying on through it
    env.send(frame(shipped, DATA_CODEWORD));
    one = frame(shipped, DATA_CODEWORD);
    env.send(one);
    env.send(frame(shipped, DATA_CODEWORD));
    env.wait_started(one);
    env.wait_cycle(one.sof_cycle + pick(1, shipped.L * shipped.P - 1));
    env.reset(pick(1, 5), 1);
    env.wait_quiet();
    env.check_counters("reset at the reset-value set");

    // Mid-traffic at another set, restored by APPLY before the next start of frame
    env.configure(other);
    env.send(frame(other, DATA_CODEWORD, 0, 1));
    one = frame(other, DATA_CODEWORD);
    env.send(one);
    env.took(other);
    env.wait_started(one);
    env.wait_cycle(one.sof_cycle + pick(1, other.L * other.P - 1));
    hold = pick(1, 5);
    cut  = now();
    fork
      env.reset(hold, 0);
      env.expect_reg(REG_ID, 32'h0, '1, "access phase in the first cycle after reset, set up in reset",
                     cut + hold);
    join
    dmg_tb_log::check(env.apb.last_access == cut + hold,
                      $sformatf("access phase at cycle %0d, reset released at %0d", env.apb.last_access,
                                cut + hold));
    env.expect_reg(REG_DEC_ACTIVE, shipped.active_word(), ACTIVE_MASK, "set after reset");
    env.configure(other);
    env.send(frame(other, DATA_CODEWORD));
    env.send(frame(other, DATA_CODEWORD));
    env.took(other);
    env.wait_quiet();
    env.check_counters("reset at another set");

    // A start of frame and an APB setup phase in the first cycle after a
    // reset in mid-traffic
    env.send(frame(other, DATA_CODEWORD, 0, 1));
    env.cycles(pick(20, 200));
    hold = pick(2, 4);
    cut  = now() + 1;
    two  = frame(shipped, DATA_CODEWORD);
    two.start_at = cut + hold;
    fork
      begin
        env.cycles(1);
        env.reset(hold, 0);
      end
      begin
        env.cycles(2);
        env.send(two);
      end
      env.write(REG_IRQ_ENABLE, 32'h3F, 4'hF, cut + hold + 1);
    join
    env.took(shipped);
    env.wait_quiet();
    dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                      $sformatf("start of frame at cycle %0d %s, reset released at %0d",
                                two.sof_cycle, two.fate.name(), cut + hold));
    env.expect_reg(REG_IRQ_ENABLE, 32'h3F, 32'h2F, "IRQ_ENABLE set up in the first cycle");
    env.check_counters("start of frame in the first cycle");

    // Reset while idle, and a write whose access phase falls inside the reset
    env.write(REG_CFG_W, 32'h7);
    env.write(REG_CTRL, 32'h5);
    fork
      env.reset(4, 0);
      begin
        env.cycles(1);
        env.write(REG_CFG_I, 32'h5, 4'hF, now() + 2);
      end
    join
    env.expect_reg(REG_CFG_W, 8, '1, "CFG_W after reset");
    env.expect_reg(REG_CFG_I, 2, '1, "CFG_I after reset");
    env.expect_reg(REG_CTRL, 32'h1, 32'h5, "CTRL after reset");
    env.expect_reg(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE after reset");
    env.expect_status(STATUS_NONE, 0, "after reset");
    env.read(REG_CNT_POSITIONS, data);
    dmg_tb_log::check(data == 0, $sformatf("CNT_POSITIONS %0d after reset", data));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_regs: register map, access rules, W1C and counters
// -----------------------------------------------------------------------------
class dmg_t_regs extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_regs", env);
  endfunction

  task reset_values();
    bit [31:0] param = '0;
    param[15:0]  = 16'(M);
    param[19:16] = 4'(D);
    param[23:20] = 4'(dmg_tb_set::w_most % 16);
    param[24]    = VARIANT_A;
    env.expect_reg(REG_ID, ID_EXPECTED, '1, "ID");
    env.expect_reg(REG_ID | 12'h2, ID_EXPECTED, '1, "ID at a byte address");
    env.expect_reg(REG_PARAM, param, '1, "PARAM");
    env.expect_reg(REG_CTRL, VARIANT_A ? 32'h3 : 32'h1, '1, "CTRL");
    env.expect_reg(REG_COMMAND, 0, '1, "COMMAND");
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 1), '1, "STATUS");
    env.expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
    env.expect_reg(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE");
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION");
    env.expect_reg(REG_CFG_W, 8, '1, "CFG_W");
    env.expect_reg(REG_CFG_I, 2, '1, "CFG_I");
    env.expect_reg(REG_CFG_P, 16, '1, "CFG_P");
    env.expect_reg(REG_CFG_L, 64, '1, "CFG_L");
    env.expect_reg(REG_CFG_T, 3, '1, "CFG_T");
    env.expect_reg(REG_CFG_J, 4, '1, "CFG_J");
    env.expect_reg(REG_DEC_ACTIVE, 32'h0010_4328, '1, "DEC_ACTIVE");
    env.expect_reg(REG_CFG_Z, M, '1, "CFG_Z");
    env.expect_reg(REG_DEC_ACTIVE_L, 64 | (M << 16), '1, "DEC_ACTIVE_L");
    env.expect_reg(REG_CFG_ES, 0, '1, "CFG_ES");
    for (int k = 0; k < COUNTER_REGS; k++) env.expect_reg(REG_CNT_POSITIONS + 12'(4 * k), 0, '1, "counter");
    for (int n = 0; n < TABLE_ENTRIES; n++)
      env.expect_reg(REG_TABLE + 12'(4 * n), 32'(env.applied.entry(n)), '1, $sformatf("TABLE[%0d]", n));
  endtask

  task read_write();
    bit [11:0] addr[9]  = '{REG_CFG_W, REG_CFG_I, REG_CFG_P, REG_CFG_L, REG_CFG_T, REG_CFG_J,
                            REG_CFG_Z, REG_CFG_ES, REG_IRQ_ENABLE};
    bit [31:0] width[9] = '{32'h1F, 32'hF, 32'hFF, 32'h3FF, 32'h7, 32'h7, CFG_Z_MASK, 32'h1, 32'h3F};
    for (int round = 0; round < 3; round++) begin
      foreach (addr[k]) begin
        bit [31:0] value = round == 0 ? '1 : $urandom();
        env.write(addr[k], value);
        env.expect_reg(addr[k], value & width[k], addr[k] == REG_IRQ_ENABLE ? 32'h2F : '1, "read back");
      end
      for (int n = 0; n < TABLE_ENTRIES; n += pick(1, 5)) begin
        bit [31:0] value = round == 0 ? '1 : $urandom();
        env.write(REG_TABLE + 12'(4 * n), value);
        env.expect_reg(REG_TABLE + 12'(4 * n), value & (M - 1), '1, "TABLE read back");
      end
    end
    env.write(REG_IRQ_ENABLE, 0);
    env.write(REG_CFG_ES, 0);

    // CTRL, with the encoder enable read as 0 in variant B
    env.write(REG_CTRL, 32'h4);
    env.expect_reg(REG_CTRL, 32'h4, '1, "CTRL");
    env.write(REG_CTRL, 32'hFFFF_FFFF);
    env.expect_reg(REG_CTRL, VARIANT_A ? 32'h7 : 32'h5, '1, "CTRL");
    env.write(REG_CTRL, 32'h3);
  endtask

  task strobes();
    env.write(REG_CFG_L, 0);
    env.write(REG_CFG_L, 32'h0000_03FF, 4'b0001);
    env.expect_reg(REG_CFG_L, 32'h0FF, '1, "CFG_L after a low byte write");
    env.write(REG_CFG_L, 32'h0000_0300, 4'b0010);
    env.expect_reg(REG_CFG_L, 32'h3FF, '1, "CFG_L after a second byte write");
    env.write(REG_CFG_L, 32'h0, 4'b0000);
    env.expect_reg(REG_CFG_L, 32'h3FF, '1, "CFG_L after a write without strobes");
    env.write(REG_CFG_L, 32'h0, 4'b1110);
    env.expect_reg(REG_CFG_L, 32'h0FF, '1, "CFG_L after an upper bytes write");
    env.write(REG_CFG_P, 32'h10);
    env.write(REG_CFG_P, 32'h0000_2200, 4'b1110);
    env.expect_reg(REG_CFG_P, 32'h10, '1, "CFG_P after a write above its byte");
    env.write(REG_CFG_L, 32'h40);
    env.write(REG_CFG_P, 32'h10);
  endtask

  task errors();
    bit [11:0] unmapped[10] = '{12'h060, 12'h0E0, 12'h06C, 12'h064, 12'h07C, 12'h0A4, 12'h0FC,
                                12'h180, 12'h200, 12'hFFC};
    bit [11:0] readonly[11] = '{REG_ID, REG_PARAM, REG_STATUS, REG_VERSION, REG_DEC_ACTIVE,
                                REG_DEC_ACTIVE_L, REG_ENC_ACTIVE, REG_ENC_ACTIVE_L, REG_CAPABILITY,
                                REG_DEC_ACTIVE_PM, REG_ENC_ACTIVE_PM};
    bit [31:0] data;
    foreach (unmapped[k]) begin
      env.read(unmapped[k], data, 1);
      dmg_tb_log::check(data == 0, $sformatf("unmapped read 0x%03h returned 0x%08h", unmapped[k], data));
      env.write(unmapped[k], $urandom(), 4'hF, -1, 1);
    end
    foreach (readonly[k]) env.write(readonly[k], $urandom(), 4'hF, -1, 1);
    env.expect_reg(REG_ID, ID_EXPECTED, '1, "ID after a write");
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION after a write");
    env.expect_reg(REG_DEC_ACTIVE, env.applied.active_word(), '1, "DEC_ACTIVE after a write");
    env.expect_reg(REG_CFG_W, 8, '1, "CFG_W after writes elsewhere");
  endtask

  task refusals();
    dmg_tb_set bad;
    int        values[][6] = '{
      '{3, 2, 16, 64, 3, STATUS_W_RANGE},
      '{dmg_tb_set::w_most + 1, 2, 16, 64, 3, STATUS_W_RANGE},
      '{31, 2, 16, 64, 3, STATUS_W_RANGE},
      '{0, 0, 0, 0, 0, STATUS_W_RANGE},
      '{6, 0, 16, 64, 3, STATUS_I_RANGE},
      '{6, 9, 16, 64, 3, STATUS_I_RANGE},
      '{6, 2, 7, 64, 3, STATUS_P_RANGE},
      '{6, 2, 15, 64, 3, STATUS_FIT_BEATS},
      '{6, 2, 0, 0, 0, STATUS_P_RANGE},
      '{6, 2, 16, 15, 3, STATUS_L_RANGE},
      '{6, 2, 16, 513, 3, STATUS_L_RANGE},
      '{6, 2, 16, 1023, 3, STATUS_L_RANGE},
      '{6, 2, 16, 64, 0, STATUS_T_RANGE},
      '{6, 2, 16, 64, 5, STATUS_T_RANGE},
      '{dmg_tb_set::w_most, 3, 23, 64, 3, STATUS_FIT_SLOT},
      '{8, 2, 16, 64, 7, STATUS_T_RANGE},
      '{4, 4, 19, 64, 3, STATUS_FIT_WB},
      '{5, 4, 20, 64, 3, STATUS_FIT_WB}
    };
    dmg_tb_set good = fixed(5, 3, 30, 20);

    // Refused while nothing is pending
    foreach (values[k]) begin
      bad = env.applied.copy();
      bad.W = values[k][0];
      bad.I = values[k][1];
      bad.P = values[k][2];
      bad.L = values[k][3];
      bad.T = values[k][4];
      dmg_tb_log::check(bad.code() == values[k][5],
                        $sformatf("plan: %s refuses with %0d, not %0d", bad.describe(), bad.code(), values[k][5]));
      env.configure(bad);
      env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, '1, "REFUSED after a refused set");
      env.write(REG_IRQ_STATUS, 0);
      env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, '1, "REFUSED after writing 0");
      env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
      env.expect_reg(REG_IRQ_STATUS, 0, '1, "REFUSED after writing 1");
      env.expect_reg(REG_DEC_ACTIVE, env.applied.active_word(), '1, "DEC_ACTIVE after a refused set");
    end

    // A refused APPLY leaves a pending set pending, an accepted one replaces it
    env.configure(good);
    bad = good.copy();
    bad.W = dmg_tb_set::w_most + 1;
    env.configure(bad);
    env.expect_status(STATUS_W_RANGE, 1, "refused while pending");
    env.write(REG_IRQ_ENABLE, 1 << EVENT_REFUSED);
    env.cycles(2);
    dmg_tb_log::check(env.ctl.irq === 1'b1, "irq low with REFUSED set and enabled");
    env.write(REG_IRQ_STATUS, '1);
    env.cycles(2);
    dmg_tb_log::check(env.ctl.irq === 1'b0, "irq high after REFUSED was cleared");
    env.write(REG_IRQ_ENABLE, 0);
    env.send(frame(good, DATA_CODEWORD, 0, 1));
    env.took(good);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, good.active_word(), '1, "pending set taken");
    env.expect_reg(REG_DEC_ACTIVE_L, good.active_length(), '1, "pending length taken");
    env.expect_status(STATUS_W_RANGE, 0, "after the take");
    env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_DEC_TAKE, '1, "DEC_TAKE");
    env.write(REG_IRQ_STATUS, '1);
    env.check_counters("refusals");
  endtask

  // An event lands delay cycles after its reference cycle (Interface 4.6):
  // a read one cycle before misses it and a read in that cycle sees it
  task first_seen(bit [11:0] addr, bit [31:0] mask, bit [31:0] clear, const ref longint events[$],
                  inout int index, input int delay);
    for (int seen = 0; seen < 2; seen++) begin
      longint    lands = events[index++] + delay;
      bit [31:0] data;
      env.write(addr, clear, 4'hF, lands - 8);
      env.read(addr, data, 0, lands - 1 + seen);
      dmg_tb_log::check(((data & mask) != 0) == seen,
                        $sformatf("register 0x%03h read %0d cycles after the event: 0x%08h",
                                  addr, delay - 1 + seen, data));
    end
  endtask

  // A clearing write landing one cycle before, with and one cycle after the event
  task collide(bit [11:0] addr, bit [31:0] mask, bit [31:0] clear, const ref longint events[$],
               inout int index, input int delay);
    for (int offset = -1; offset <= 1; offset++) begin
      longint    lands = events[index++] + delay;
      bit [31:0] data;
      env.write(addr, clear, 4'hF, lands - 1 + offset);
      env.read(addr, data, 0, lands + (offset > 0 ? offset : 0) + 1);
      dmg_tb_log::check(((data & mask) != 0) == (offset <= 0),
                        $sformatf("register 0x%03h: clearing write %0d cycles from an event leaves 0x%08h",
                                  addr, offset, data));
    end
  endtask

  task collisions();
    dmg_tb_set   set = fixed(5, 2, 24, 24);
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      events[$];
    int          index;
    env.configure(set);
    env.took(set);
    one = frame(set, DATA_CODEWORD, 0, 1);
    for (int t = 2; t < 24; t += 2) one.errors.push_back(error(ERR_EXTRA_BEAT, t, 16));
    env.send(one);
    two = frame(set, DATA_CODEWORD);
    env.send(two);
    env.wait_started(one);

    // Cadence errors: CNT_CADENCE and IRQ_STATUS.CADENCE
    for (int t = 2; t < 24; t += 2) events.push_back(one.sof_cycle + longint'(t) * set.P + 16);
    index = 0;
    first_seen(REG_CNT_CADENCE, '1, 0, events, index, 3);
    collide(REG_CNT_CADENCE, '1, 0, events, index, 3);
    first_seen(REG_IRQ_STATUS, 1 << EVENT_CADENCE, 1 << EVENT_CADENCE, events, index, 2);
    collide(REG_IRQ_STATUS, 1 << EVENT_CADENCE, 1 << EVENT_CADENCE, events, index, 2);

    // Emitted positions: CNT_POSITIONS
    while (!two.scheduled) env.cycles(1);
    events.delete();
    for (int t = 1; t < 20; t += 2) events.push_back(two.records[t].due());
    index = 0;
    first_seen(REG_CNT_POSITIONS, '1, 0, events, index, 2);
    collide(REG_CNT_POSITIONS, '1, 0, events, index, 2);

    env.wait_quiet();
    env.write(REG_IRQ_STATUS, '1);
    for (int k = 0; k < 8; k++) env.write(REG_CNT_POSITIONS + 12'(4 * k), 0);
    env.latency.emitted_since_clear = 0;
    env.line.cadence_expected       = 0;
    env.line.recon_expected         = 0;
    env.check_counters("after the collisions");
  endtask

  // DEC_EN = 0: no start of frame is taken and the beats are not counted
  task disabled();
    dmg_tb_frame one = frame(env.applied, DATA_CODEWORD, 0, 1);
    env.write(REG_CTRL, 32'h2);
    env.line.dec_enabled = 0;
    env.send(one);
    env.wait_quiet();
    dmg_tb_log::check(one.fate == FATE_IGNORED, "frame taken with DEC_EN low in the plan");
    env.write(REG_CTRL, 32'h3);
    env.line.dec_enabled = 1;
    env.send(frame(env.applied, DATA_CODEWORD, 0, 1));
    env.wait_quiet();
    env.check_counters("DEC_EN");
  endtask

  task body();
    env.budget = 120_000;
    env.reset();
    env.capability();
    reset_values();
    read_write();
    strobes();
    env.reset();
    errors();
    refusals();
    collisions();
    disabled();
  endtask
endclass

// -----------------------------------------------------------------------------
// t_random_init: traffic from a random start state of the design
// -----------------------------------------------------------------------------
class dmg_t_random_init extends dmg_tb_test;
  function new(dmg_tb_env env);
    super.new("t_random_init", env);
  endfunction

  task body();
    dmg_tb_set set = draw(32, 24);
    env.budget = dmg_tb_env::cost(set, 3) + 3000;
    env.reset();
    env.expect_status(STATUS_NONE, 0, "after reset from a random state");
    run_set(set, 3);
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_test(string name, dmg_tb_env env);
  dmg_t1_smoke      smoke;
  dmg_t_all_t       all_t;
  dmg_t_random      random;
  dmg_t_target      target;
  dmg_t_corners     corners;
  dmg_t_cadence     cadence;
  dmg_t_reconfig    reconfig;
  dmg_t_reset       reset;
  dmg_t_regs        regs;
  dmg_t_random_init random_init;
  case (name)
    "t1_smoke":      begin smoke       = new(env); return smoke;       end
    "t_all_t":       begin all_t       = new(env); return all_t;       end
    "t_random":      begin random      = new(env); return random;      end
    "t_target":      begin target      = new(env); return target;      end
    "t_corners":     begin corners     = new(env); return corners;     end
    "t_cadence":     begin cadence     = new(env); return cadence;     end
    "t_reconfig":    begin reconfig    = new(env); return reconfig;    end
    "t_reset":       begin reset       = new(env); return reset;       end
    "t_regs":        begin regs        = new(env); return regs;        end
    "t_random_init": begin random_init = new(env); return random_init; end
    default:         return make_extra_test(name, env);
  endcase
endfunction
