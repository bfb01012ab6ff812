// =============================================================================
// dmg_tb_tests_extra.svh : set takes, decoder enable, APPLY races, M = 8
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_extra_test extends dmg_tb_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // The whole STATUS word, read in a given cycle
  task expect_state(bit pending, bit wait_idle, bit idle, string what, longint at = -1);
    env.expect_reg(REG_STATUS, env.status_word(pending, wait_idle, idle), '1, what, at);
  endtask

  task expect_active(dmg_tb_set set, string what, longint at = -1);
    env.expect_reg(REG_DEC_ACTIVE, set.active_word(), '1, what, at);
    env.expect_reg(REG_DEC_ACTIVE_L, set.active_length(), '1, what, at < 0 ? at : at + 4);
  endtask

  // Same W and P unless given, another I or T, a new L and table
  function dmg_tb_set variant(dmg_tb_set from, int w = -1, int p = -1);
    dmg_tb_set set;
    do begin
      set   = from.copy();
      set.W = w > 0 ? w : from.W;
      set.P = p > 0 ? p : from.P;
      set.I = pick(1, I_MAX);
      set.T = pick(1, T_MAX);
      set.L = pick(16, 24);
    end while (set.code() != STATUS_OK || set.active_word() == from.active_word());
    set.fill(TABLE_RANDOM);
    return set;
  endfunction

  // Start cycle of a frame sent back to back after one already scheduled
  static function longint follows(dmg_tb_frame frame);
    return frame.sof_cycle + longint'(frame.L()) * frame.P();
  endfunction

  task wait_scheduled(dmg_tb_frame frame);
    while (!frame.scheduled && !frame.done) env.cycles(1);
  endtask
endclass

// -----------------------------------------------------------------------------
// t_sync_set: with SYNC_SET only a new-set start of frame takes a set
// -----------------------------------------------------------------------------
class dmg_t_sync_set extends dmg_tb_extra_test;
  function new(dmg_tb_env env);
    super.new("t_sync_set", env);
  endfunction

  task body();
    dmg_tb_set   base  = fixed(5, 2, 20, 20);
    dmg_tb_set   table_only;
    dmg_tb_set   wider;
    dmg_tb_set   longer;
    dmg_tb_frame first;
    dmg_tb_frame one;
    dmg_tb_frame two;
    dmg_tb_frame taker;
    dmg_tb_frame after;
    dmg_tb_frame keep;
    dmg_tb_frame lost;
    dmg_tb_frame taken;
    longint      idle_at;
    env.budget = 60_000;
    env.reset();
    env.write(REG_CTRL, 32'h7);

    // First frame takes the base set with the new-set bit
    env.configure(base);
    first = frame(base, DATA_CODEWORD, 0, 1);
    first.new_set = 1;
    env.send(first);
    env.took(base);
    env.wait_started(first);

    // A table change waits for the new-set bit
    table_only = base.copy();
    table_only.fill(TABLE_RANDOM);
    env.configure(table_only);
    env.write(REG_IRQ_STATUS, 32'(1) << EVENT_DEC_TAKE);
    one = frame(base, DATA_CODEWORD);
    env.send(one);
    two = frame(base, DATA_NOISY);
    if (!env.stimulus.has_noise()) two.data = DATA_CODEWORD;
    env.send(two);
    taker = frame(table_only, DATA_CODEWORD);
    taker.new_set = 1;
    env.send(taker);
    after = frame(table_only, DATA_CODEWORD);
    env.send(after);

    env.wait_started(one);
    expect_state(1, 0, 0, "table change pending past a start of frame without the new-set bit",
                 one.sof_cycle + base.P);
    env.wait_started(two);
    expect_state(1, 0, 0, "table change pending past a second start of frame without the bit",
                 two.sof_cycle + base.P);
    env.expect_reg(REG_IRQ_STATUS, 0, 32'(1) << EVENT_DEC_TAKE, "DEC_TAKE before the new-set bit",
                   two.sof_cycle + base.P + 4);
    env.wait_started(taker);
    env.took(table_only);
    expect_state(0, 0, 0, "table change taken by the new-set bit", taker.sof_cycle + base.P);
    env.expect_reg(REG_IRQ_STATUS, 32'(1) << EVENT_DEC_TAKE, 32'(1) << EVENT_DEC_TAKE,
                   "DEC_TAKE after the new-set bit", taker.sof_cycle + base.P + 4);

    // A W change, then a start of frame without the bit: kept, no drop
    env.wait_started(after);
    wider = table_only.copy();
    wider.W = 6;
    wider.fill(TABLE_RANDOM);
    env.configure(wider);
    keep = frame(table_only, DATA_CODEWORD);
    env.send(keep);
    lost = frame(wider, DATA_CODEWORD);
    lost.new_set = 1;
    env.send(lost);
    taken = frame(wider, DATA_CODEWORD, 0, 1);
    taken.new_set = 1;
    taken.shift   = 3 * wider.P;
    env.send(taken);
    env.send(frame(wider, env.any_data()));

    env.wait_started(keep);
    expect_state(1, 0, 0, "W change pending past a start of frame without the bit", keep.sof_cycle + base.P);
    env.expect_reg(REG_CNT_RECON_DROP, 0, '1, "no drop for a start of frame without the bit",
                   keep.sof_cycle + base.P + 4);

    // With the bit while busy: dropped, counted, DEC_WAIT until idle
    env.wait_started(lost);
    dmg_tb_log::check(lost.fate == FATE_DROPPED_RECON,
                      $sformatf("plan: new-set frame while busy is %s", lost.fate.name()));
    idle_at = env.line.idle_cycle();
    expect_state(1, 1, 0, "dropped for the W change", lost.sof_cycle + base.P);
    env.expect_reg(REG_CNT_RECON_DROP, 1, '1, "one drop counted", lost.sof_cycle + base.P + 4);
    env.expect_reg(REG_IRQ_STATUS, 32'(1) << EVENT_RECON_DROP, 32'(1) << EVENT_RECON_DROP,
                   "RECON_DROP after the drop", lost.sof_cycle + base.P + 8);
    expect_state(1, 1, 0, "waiting for idle one slot before it", idle_at - base.P);
    expect_state(1, 1, 0, "waiting in the idle cycle", idle_at);
    expect_state(1, 0, 1, "idle one cycle after the idle cycle", idle_at + 2);

    // With the bit after idle: taken
    env.wait_started(taken);
    dmg_tb_log::check(taken.fate == FATE_ACCEPTED, $sformatf("plan: new-set frame after idle is %s",
                                                              taken.fate.name()));
    env.took(wider);
    expect_state(0, 0, 0, "W change taken after idle", taken.sof_cycle + wider.P);
    expect_active(wider, "W change taken after idle", taken.sof_cycle + wider.P + 4);
    env.wait_quiet();
    env.check_counters("SYNC_SET, table then W change");

    // Idle decoder, pending P change, start of frame without the bit: old set
    longer = wider.copy();
    longer.P = 24;
    longer.fill(TABLE_RANDOM);
    env.configure(longer);
    env.send(frame(wider, DATA_CODEWORD, 0, 1));
    env.wait_quiet();
    expect_active(wider, "idle start of frame without the bit keeps the set");
    expect_state(1, 0, 1, "P change still pending");
    one = frame(longer, DATA_CODEWORD, 0, 1);
    one.new_set = 1;
    env.send(one);
    env.send(frame(longer, DATA_CODEWORD));
    env.took(longer);
    env.wait_quiet();
    expect_active(longer, "idle start of frame with the bit takes the set");
    expect_state(0, 0, 1, "P change taken");
    env.check_counters("SYNC_SET, idle");
    env.write(REG_CTRL, 32'h3);
  endtask
endclass

// -----------------------------------------------------------------------------
// t_dec_enable: DEC_EN low while a frame is in flight, then high again
// -----------------------------------------------------------------------------
class dmg_t_dec_enable extends dmg_tb_extra_test;
  function new(dmg_tb_env env);
    super.new("t_dec_enable", env);
  endfunction

  task body();
    dmg_tb_set   set  = fixed(5, 2, 20, 20);
    dmg_tb_set   wide = set.copy();
    dmg_tb_frame one;
    dmg_tb_frame two;
    dmg_tb_frame ignored;
    dmg_tb_frame later;
    int          cut;
    env.budget = 40_000;
    env.reset();
    env.configure(set);

    // Two frames, the second with a missing beat after the enable falls
    cut = pick(1, set.L / 2 - 1);
    one = frame(set, DATA_CODEWORD, 0, 1);
    env.send(one);
    two = frame(set, DATA_CODEWORD);
    two.errors.push_back(error(ERR_MISSING_BEAT, pick(set.L / 2, set.L - set.tails() - 1), pick(0, 15)));
    env.send(two);
    env.took(set);
    env.wait_started(two);

    // DEC_EN low inside the second frame
    env.write(REG_CTRL, 32'h2, 4'hF, two.sof_cycle + longint'(cut) * set.P + pick(0, set.P - 1));
    env.line.dec_enabled = 0;
    env.expect_reg(REG_CTRL, 32'h0, 32'h5, "CTRL with DEC_EN low");

    // A pending P change: later starts of frame are neither taken nor dropped
    wide.P = 24;
    wide.fill(TABLE_RANDOM);
    env.configure(wide);
    ignored = frame(set, DATA_CODEWORD);
    env.send(ignored);
    later = frame(wide, DATA_CODEWORD);
    env.send(later);
    env.wait_started(ignored);
    dmg_tb_log::check(ignored.fate == FATE_IGNORED, $sformatf("plan: frame with DEC_EN low is %s",
                                                               ignored.fate.name()));
    expect_state(1, 0, 0, "busy with DEC_EN low", ignored.sof_cycle + set.P);
    env.expect_reg(REG_CNT_RECON_DROP, 0, '1, "no drop with DEC_EN low", ignored.sof_cycle + set.P + 4);
    env.wait_started(later);
    expect_state(1, 0, 1, "idle with DEC_EN low", later.sof_cycle + set.P);
    env.wait_quiet();
    dmg_tb_log::check(env.latency.emitted == longint'(2 * set.L),
                      $sformatf("%0d positions emitted, the two accepted frames hold %0d",
                                env.latency.emitted, 2 * set.L));
    expect_active(set, "set kept with DEC_EN low");
    env.check_counters("DEC_EN low");

    // DEC_EN high again: the next start of frame takes the pending set
    env.write(REG_CTRL, 32'h3);
    env.line.dec_enabled = 1;
    one = frame(wide, DATA_CODEWORD, 0, 1);
    one.shift = pick(0, 40);
    env.send(one);
    env.send(frame(wide, env.any_data()));
    env.took(wide);
    env.wait_quiet();
    expect_active(wide, "set taken after DEC_EN high");
    expect_state(0, 0, 1, "after DEC_EN high");
    env.check_counters("DEC_EN high again");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_apply_race: APPLY_DEC around a start of frame, and while a set is pending
// -----------------------------------------------------------------------------
class dmg_t_apply_race extends dmg_tb_extra_test;
  function new(dmg_tb_env env);
    super.new("t_apply_race", env);
  endfunction

  // The set a frame is decoded with follows from the APPLY offset
  task busy_race(ref dmg_tb_set base, ref dmg_tb_frame previous, input int offset);
    dmg_tb_set   next  = variant(base);
    longint      start = follows(previous);
    bit          takes = offset <= 0;
    dmg_tb_frame racer;
    dmg_tb_frame follower;
    string       what  = $sformatf("busy start of frame, APPLY at offset %0d", offset);

    env.configure(next, 0);
    racer = frame(takes ? next : base, DATA_CODEWORD);
    env.send(racer);
    follower = frame(next, DATA_CODEWORD);
    env.send(follower);
    env.apply_dec(start + offset);
    wait_scheduled(racer);
    dmg_tb_log::check(racer.sof_cycle == start && racer.fate == FATE_ACCEPTED,
                      $sformatf("%s: plan starts at %0d %s, expected %0d", what, racer.sof_cycle,
                                racer.fate.name(), start));
    expect_state(!takes, 0, 0, what, start + base.P);
    expect_active(takes ? next : base, what, start + base.P + 4);
    wait_scheduled(follower);
    expect_state(0, 0, 0, {what, ", following frame"}, follower.sof_cycle + base.P);
    expect_active(next, {what, ", following frame"}, follower.sof_cycle + base.P + 4);
    env.took(next);
    base     = next;
    previous = follower;
  endtask

  // A set pending before the start of frame and a second APPLY at offset -1, 0
  // or +1, two slots apart from the frame before to leave time for both APPLYs.
  // The start of frame takes the newest set applied in its cycle or earlier.
  task pending_race(ref dmg_tb_set base, ref dmg_tb_frame previous, input int offset);
    dmg_tb_set   first  = variant(base);
    dmg_tb_set   second = variant(first);
    longint      start;
    dmg_tb_set   taken  = offset <= 0 ? second : first;
    dmg_tb_frame racer;
    dmg_tb_frame follower;
    string       what   = $sformatf("pending set, second APPLY at offset %0d", offset);

    env.configure(first);
    env.configure(second, 0);
    start = follows(previous) + 2 * previous.P();
    racer = frame(taken, DATA_CODEWORD, 2);
    env.send(racer);
    follower = frame(second, DATA_CODEWORD);
    env.send(follower);
    env.apply_dec(start + offset);
    wait_scheduled(racer);
    dmg_tb_log::check(racer.sof_cycle == start, $sformatf("%s: plan starts at %0d, expected %0d", what,
                                                           racer.sof_cycle, start));
    expect_state(offset > 0, 0, 0, what, start + base.P);
    expect_active(taken, what, start + base.P + 4);
    wait_scheduled(follower);
    expect_state(0, 0, 0, {what, ", following frame"}, follower.sof_cycle + base.P);
    expect_active(second, {what, ", following frame"}, follower.sof_cycle + base.P + 4);
    env.took(second);
    base     = second;
    previous = follower;
  endtask

  // An idle start of frame at a fixed cycle, the APPLY moving W and P
  task idle_race(ref dmg_tb_set base, input int offset, int w, int p);
    dmg_tb_set   moved = variant(base, w, p);
    bit          takes = offset <= 0;
    longint      start;
    dmg_tb_frame racer;
    string       what  = $sformatf("idle start of frame, APPLY at offset %0d", offset);

    env.configure(moved, 0);
    start = now() + 40;
    racer = frame(takes ? moved : base, DATA_CODEWORD);
    racer.start_at = start;
    env.send(racer);
    env.send(frame(moved, DATA_CODEWORD, 0, !takes));
    env.apply_dec(start + offset);
    wait_scheduled(racer);
    dmg_tb_log::check(racer.fate == FATE_ACCEPTED, $sformatf("%s: plan %s", what, racer.fate.name()));
    expect_state(!takes, 0, 0, what, start + base.P);
    expect_active(takes ? moved : base, what, start + base.P + 4);
    env.took(moved);
    env.wait_quiet();
    expect_active(moved, {what, ", after the frames"});
    expect_state(0, 0, 1, {what, ", after the frames"});
    base = moved;
  endtask

  task body();
    dmg_tb_set   base = fixed(5, 2, 20, 16);
    dmg_tb_set   first;
    dmg_tb_set   second;
    dmg_tb_set   refused;
    dmg_tb_frame previous;
    dmg_tb_frame racer;
    env.budget = 60_000;
    env.reset();
    env.configure(base);
    previous = frame(base, DATA_CODEWORD, 0, 1);
    env.send(previous);
    env.took(base);
    env.wait_started(previous);

    // Busy starts of frame
    for (int offset = -1; offset <= 1; offset++) busy_race(base, previous, offset);
    pending_race(base, previous, 0);
    pending_race(base, previous, -1);
    pending_race(base, previous, 1);

    // A second APPLY replaces the pending set, a refused one leaves it
    first  = variant(base);
    second = variant(first);
    env.configure(first);
    env.configure(second);
    refused   = second.copy();
    refused.W = 3;
    env.configure(refused);
    expect_state(1, 0, 0, "refused APPLY while a set is pending");
    env.expect_status(STATUS_W_RANGE, 1, "refused APPLY while a set is pending");
    env.write(REG_IRQ_STATUS, 32'(1) << EVENT_REFUSED);
    racer = frame(second, DATA_CODEWORD);
    env.send(racer);
    env.took(second);
    base = second;
    wait_scheduled(racer);
    expect_state(0, 0, 0, "replaced set taken", racer.sof_cycle + base.P);
    expect_active(second, "replaced set taken", racer.sof_cycle + base.P + 4);
    env.wait_quiet();
    env.check_counters("APPLY races while busy");

    // Idle starts of frame with W and P changes
    idle_race(base, -1, 6, 24);
    idle_race(base, 0, 4, 18);
    idle_race(base, 1, 5, 20);
    env.check_counters("APPLY races while idle");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_m8: random sets and frames without channel cases, meant for M = 8
// -----------------------------------------------------------------------------
class dmg_t_m8 extends dmg_tb_extra_test;
  function new(dmg_tb_env env);
    super.new("t_m8", env);
  endfunction

  task body();
    int          count = plusarg("SETS", 4);
    dmg_tb_frame last;
    env.budget = 2000;
    env.reset();
    env.capability();
    for (int s = 0; s < count; s++) begin
      dmg_tb_set set      = pick(0, 4) == 0 ? draw(255, 20) : draw(64, 40);
      bit        new_grid = !set.same_grid(env.applied);
      int        frames   = pick(1, 3);
      env.budget += dmg_tb_env::cost(set, frames) + longint'(env.applied.W + 4) * env.applied.P +
                    longint'(frames) * 4 * set.P;
      if (last != null) env.wait_started(last);
      env.configure(set);
      for (int n = 0; n < frames; n++) begin
        last = frame(set, n == 0 ? DATA_CODEWORD : env.any_data());
        last.new_set = $urandom_range(1);
        if (n == 0 && new_grid) last.after_idle = 1;
        else if (pick(0, 3) == 0) last.gap_slots = pick(1, 3);
        if (last.after_idle) last.shift = pick(0, set.P - 1);
        env.send(last);
      end
      env.took(set);
    end
    env.wait_quiet();
    env.check_counters("random sets");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_extra_test(string name, dmg_tb_env env);
  dmg_t_sync_set   sync_set;
  dmg_t_dec_enable dec_enable;
  dmg_t_apply_race apply_race;
  dmg_t_m8         m8;
  case (name)
    "t_sync_set":   begin sync_set   = new(env); return sync_set;   end
    "t_dec_enable": begin dec_enable = new(env); return dec_enable; end
    "t_apply_race": begin apply_race = new(env); return apply_race; end
    "t_m8":         begin m8         = new(env); return m8;         end
    default: begin
      dmg_tb_test test = make_counters_test(name, env);
      return test != null ? test : make_codec_test(name, env);
    end
  endcase
endfunction
