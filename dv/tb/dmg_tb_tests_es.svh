// =============================================================================
// dmg_tb_tests_es.svh : directed tests of early stopping
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_es_test extends dmg_tb_r_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  dmg_tb_es_plan plan;
  longint        refused_mark;

  // Reset, CAPABILITY, and CNT_SKIP with the issue counts at every counter check
  task start_es();
    plan = env.es.plan;
    start();
    env.es_used  = 1;
    env.es.watch = 1;
    refused_mark = env.es.count(dmg_tb_coverage::ES_REFUSED);
  endtask

  // A set of J = 4 on the shipped table with the given fields, at the
  // largest Z whose beats fit the slot
  function dmg_tb_set es_set(int w, int i, int p, int l, int es);
    dmg_tb_set set = new();
    set.W  = w;
    set.I  = i;
    set.P  = p;
    set.L  = l;
    set.ES = es;
    if (4 * QUARTERS > p) begin
      set.Z = (p / 4) * QUARTER;
      set.fill(TABLE_SHIPPED);
    end
    if (set.code() != STATUS_OK) dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    return set;
  endfunction

  // Shortest slot from 16 cycles up that fits W and I on this build
  function int fit_p(int w, int i);
    dmg_tb_set set = new();
    int        least;
    set.W = w;
    set.I = i;
    least = (i - 1) * set.spacing() + set.steps();
    if ((i - 1) * set.spacing() + D + 1 > least) least = (i - 1) * set.spacing() + D + 1;
    return least > 16 ? least : 16;
  endfunction

  // Skips of every frame in the model against the plan, where the plan is
  // exact, and every issue of a whole frame either valid or skipped
  function void expect_frames(dmg_tb_frame frames[$], string what);
    foreach (frames[n]) begin
      dmg_tb_frame one = frames[n];
      longint      skipped;
      longint      issued;
      if (one.fate != FATE_ACCEPTED) continue;
      skipped = dmg_tb_es_model::frame_skipped(env.scoreboard.model, one.accepted_number);
      issued  = dmg_tb_es_model::frame_issued(env.scoreboard.model, one.accepted_number);
      dmg_tb_log::check(skipped + issued == longint'(one.L()) * one.set.W * one.set.I,
                        $sformatf("%s: frame %0d has %0d issues and %0d skips in the model, W I L = %0d", what,
                                  one.id, issued, skipped, longint'(one.L()) * one.set.W * one.set.I));
      if (!plan.frame_exact.exists(one.id) || !plan.frame_exact[one.id]) continue;
      dmg_tb_log::check(skipped == plan.frame_skipped[one.id],
                        $sformatf("%s: frame %0d (%s) has %0d skips in the model, the skip plan gives %0d", what,
                                  one.id, one.set.describe(), skipped, plan.frame_skipped[one.id]));
    end
  endfunction

  // Frames of one set on the line, the first after idle when the grid moves
  task send_set(dmg_tb_set set, int count, data_kind_e data, ref dmg_tb_frame sent[$]);
    bit new_grid = !set.same_grid(env.applied);
    env.configure(set);
    for (int k = 0; k < count; k++) begin
      dmg_tb_frame one = frame(set, data, 0, k == 0 && new_grid);
      env.send(one);
      sent.push_back(one);
    end
    env.took(set);
  endtask

  // Once quiet: the plan's count where exact, the refusals of the pending
  // term against the model, and the counters and issues. The bounds check
  // the stimulus, since the plan is cleared with the counters.
  task settle(dmg_tb_frame sent[$], string what, longint least_skips = -1, longint most_skips = -1);
    longint refusals;
    env.wait_quiet();
    plan.finish_grid();
    if (least_skips >= 0)
      dmg_tb_log::check(plan.exact && plan.skipped >= least_skips,
                        $sformatf("plan: %s skips %0d issues (%s), at least %0d expected", what, plan.skipped,
                                  plan.exact ? "exact" : "inexact", least_skips));
    if (most_skips >= 0)
      dmg_tb_log::check(plan.skipped <= most_skips,
                        $sformatf("plan: %s skips %0d issues, at most %0d expected", what, plan.skipped, most_skips));
    refusals = env.es.count(dmg_tb_coverage::ES_REFUSED) - refused_mark;
    if (plan.exact)
      dmg_tb_log::check(refusals == plan.refused,
                        $sformatf("%s: %0d skips refused by the pending term in the model, the skip plan gives %0d",
                                  what, refusals, plan.refused));
    refused_mark = env.es.count(dmg_tb_coverage::ES_REFUSED);
    expect_frames(sent, what);
    env.check_counters(what);
  endtask

  // CNT_SKIP read in a given cycle of traffic, against the skips of the plan
  // whose increment landed by then, three cycles after their issue
  task read_skips(longint at, string what);
    bit [31:0] data;
    longint    landed = 0;
    plan.advance(at);
    foreach (plan.skip_cycles[k]) if (plan.skip_cycles[k] + 3 <= at) landed++;
    env.read(REG_CNT_SKIP, data, 0, at);
    if (plan.exact)
      dmg_tb_log::check(data == 32'(landed), $sformatf("%s: CNT_SKIP read in cycle %0d is %0d, the skip plan gives %0d",
                                                       what, at, data, landed));
  endtask

  // A codeword with a channel value of 0 in one parity bit of each position given
  function dmg_tb_frame zeroed(dmg_tb_set set, int positions[$]);
    dmg_tb_frame one = frame(set, DATA_CODEWORD);
    env.stimulus.fill(one);
    foreach (positions[n]) begin
      int t = positions[n];
      one.llr[t * BITS + set.Z + pick(0, set.Z - 1)] = 0;
      one.zero_parity[t] = 1;
    end
    return one;
  endfunction

  // A saturated codeword whose parity bit at lane r of position t is given
  // the magnitude m with the wrong sign, sent after idle. The plan cannot
  // follow such a frame, and the line numbers a frame as it is queued.
  function dmg_tb_frame send_wrong_bit(dmg_tb_set set, int t, int r, int m);
    dmg_tb_frame one = frame(set, DATA_SATURATED);
    int          b   = t * BITS + set.Z + r;
    env.stimulus.fill(one);
    one.llr[b]     = one.llr[b] < 0 ? byte'(m) : byte'(-m);
    one.after_idle = 1;
    env.line.send(one);
    plan.unclean[one.id] = 1;
    return one;
  endfunction

  // Skipped issues of each row block of a frame, model against plan, and
  // the given count for those from position first to last
  function void expect_rows(dmg_tb_frame one, int first, int last, int expected, string what);
    int wrong = 0;
    if (!plan.frame_exact.exists(one.id) || !plan.frame_exact[one.id]) begin
      dmg_tb_log::fail($sformatf("%s: the skip plan of frame %0d is inexact", what, one.id));
      return;
    end
    for (int t = 0; t < one.L(); t++) begin
      int model_skips = env.es.row_skips.exists(one.id) && env.es.row_skips[one.id].exists(t) ?
                        env.es.row_skips[one.id][t] : 0;
      int plan_skips  = plan.row_skips[one.id][t];
      if (model_skips != plan_skips && wrong++ < 4)
        dmg_tb_log::fail($sformatf("%s: row block %0d skipped %0d times in the model, the skip plan gives %0d",
                                   what, t, model_skips, plan_skips));
      if (expected >= 0 && t >= first && t <= last && plan_skips != expected)
        dmg_tb_log::fail($sformatf("%s: row block %0d skipped %0d times of %0d in the skip plan, %0d expected", what,
                                   t, plan_skips, one.set.W * one.set.I, expected));
    end
  endfunction

  // Events of the model for visits of row block row issued at cycle visit
  function int caused(int kind, int row, longint visit, bit flip_needed = 0);
    int found = 0;
    foreach (env.es.seen[n]) begin
      dmg_es_event one = env.es.seen[n];
      if (dmg_tb_es_model::event_kind(one) != kind && !(kind == dmg_tb_coverage::ES_LOST_ZERO && one.zero)) continue;
      if (one.other != row || (visit >= 0 && one.visit != visit)) continue;
      if (flip_needed && !one.flip) continue;
      found++;
    end
    return found;
  endfunction
endclass

// -----------------------------------------------------------------------------
// t_es_clean: noise-free frames, where no visit disturbs
// -----------------------------------------------------------------------------
// A row block settles with its first visit, and every later issue is
// skipped unless a neighbour's visit is pending. At the reset set a row
// block away from the frame edges is skipped 13 times of 16.
class dmg_t_es_clean extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_clean", env);
  endfunction

  // A codeword frame, then saturated ones
  task phase(dmg_tb_set set, int count, string what, longint least_skips, bit none = 0,
             ref dmg_tb_frame sent[$]);
    send_set(set, 1, DATA_CODEWORD, sent);
    for (int k = 1; k < count; k++) begin
      sent.push_back(frame(set, DATA_SATURATED));
      env.send(sent[k]);
    end
    settle(sent, what, none ? 0 : least_skips, none ? 0 : -1);
  endtask

  task body();
    int          w_most;
    dmg_tb_set   sets[$];
    dmg_tb_frame sent[$];
    env.budget = 200_000;
    start_es();
    w_most = dmg_tb_set::w_most;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // Reset set with ES = 1, one long frame alone
    sets.push_back(es_set(8, 2, 16, 64, 1));
    phase(sets[0], 1, "reset set with ES = 1", 1, 0, sent);
    if (dmg_tb_set::rows == 2) expect_rows(sent[0], 8, sent[0].L() - 9, 13, "reset set");
    else expect_rows(sent[0], 0, 0, -1, "reset set");
    sent.delete();

    // Widest window at I = 2
    sets.push_back(es_set(w_most, 2, 16, 24, 1));
    phase(sets[1], 2, $sformatf("W = %0d, I = 2", w_most), 1, 0, sent);
    expect_rows(sent[0], 0, 0, -1, "widest window");
    sent.delete();

    // Three passes in the reset slot, on the shortest slot that fits at R = 1
    sets.push_back(es_set(8, 3, fit_p(8, 3), 24, 1));
    phase(sets[2], 2, $sformatf("W = 8, I = 3, P = %0d", sets[2].P), 1, 0, sent);
    expect_rows(sent[1], 0, 0, -1, "W = 8, I = 3");
    sent.delete();

    // I = 1: skips fall in the slots after the first
    sets.push_back(es_set(w_most, 1, 16, 20, 1));
    phase(sets[3], 2, "I = 1", 1, 0, sent);
    sent.delete();

    // I = 8 at the shortest slot that fits
    sets.push_back(es_set(8, 8, fit_p(8, 8), 16, 1));
    phase(sets[4], 1, $sformatf("W = 8, I = 8, P = %0d", sets[4].P), 1, 0, sent);
    sent.delete();

    // The same traffic with ES = 0 skips nothing
    sets.push_back(sets[1].copy());
    sets[5].ES = 0;
    phase(sets[5], 1, "W = W_MAX, I = 2, ES = 0", 0, 1, sent);
    sent.delete();

    dmg_tb_log::check(env.es.plan_wrong == 0 && env.es.probe_wrong == 0,
                      $sformatf("%0d issues against the plan and %0d against the probe were wrong", env.es.plan_wrong,
                                env.es.probe_wrong));
    encode('{sets[1]}, 1, "encoder at ES = 1");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_entering: the entering row block at W = W_MAX
// -----------------------------------------------------------------------------
// The row block at index W - 1 has a clear bit, so its first visit runs in
// every slot, at the shortest slot with I = 1 and at P = 16 with I = 2.
class dmg_t_es_entering extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_entering", env);
  endfunction

  task body();
    int          w_most;
    dmg_tb_set   sets[$];
    dmg_tb_frame sent[$];
    longint      entered;
    env.budget = 120_000;
    start_es();
    w_most = dmg_tb_set::w_most;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    sets.push_back(es_set(w_most, 1, 8, 32, 1));
    sets.push_back(es_set(w_most, 2, 16, 32, 1));
    foreach (sets[k]) begin
      entered = env.es.entering_wide;
      send_set(sets[k], 2, k == 0 ? DATA_CODEWORD : DATA_SATURATED, sent);
      settle(sent, $sformatf("W = %0d, I = %0d, P = %0d", sets[k].W, sets[k].I, sets[k].P), 1);
      dmg_tb_log::check(env.es.entering_wide - entered == 2 * sets[k].L,
                        $sformatf("%0d first visits of an entering row block at W = %0d, %0d expected",
                                  env.es.entering_wide - entered, sets[k].W, 2 * sets[k].L));
      foreach (sent[n]) expect_rows(sent[n], 0, 0, -1, "entering row blocks");
      sent.delete();
    end
    dmg_tb_log::check(env.es.entering_skipped == 0,
                      $sformatf("%0d first visits of an entering row block skipped in the model",
                                env.es.entering_skipped));
    dmg_tb_log::check(env.es.plan_wrong == 0 && env.es.probe_wrong == 0,
                      $sformatf("%0d issues against the plan and %0d against the probe were wrong", env.es.plan_wrong,
                                env.es.probe_wrong));
    encode('{sets[1]}, 1, "encoder at ES = 1, W = W_MAX");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_mixed: frames of ES = 1 and ES = 0 in one window
// -----------------------------------------------------------------------------
// Frames of L = 16 at W = 16 run back to back, three in flight, with ES set
// and clear next to each other in both orders. At a frame boundary inside a
// pair, processor 0 skips while processor 1 issues, and the reverse.
class dmg_t_es_mixed extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_mixed", env);
  endfunction

  task body();
    dmg_tb_set   base;
    dmg_tb_set   sets[$];
    dmg_tb_frame sent[$];
    dmg_tb_frame one;
    dmg_tb_frame carrier;
    int          pattern[$] = '{1, 0, 1, 1, 0, 0, 1, 0, 1};
    longint      apply_at;
    env.budget = 150_000;
    start_es();
    if (!pair_build()) return;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);
    fork
      watch_flight();
    join_none

    // Back to back, each frame's set applied while the frame before is on the line
    base = es_set(16, 2, 16, 16, 0);
    foreach (pattern[k]) begin
      dmg_tb_set set = base.copy();
      set.ES = pattern[k];
      if (k % 3 == 2) set.fill(TABLE_RANDOM);
      sets.push_back(set);
    end
    foreach (sets[k]) begin
      if (one != null) env.wait_started(one);
      env.configure(sets[k]);
      one = frame(sets[k], k % 2 ? DATA_SATURATED : DATA_CODEWORD, 0, k == 0);
      env.send(one);
      env.took(sets[k]);
      sent.push_back(one);

      // CNT_SKIP read during the traffic, early enough in the frame that the
      // next set is applied before it ends
      if (k > 0 && k < sets.size() - 1) begin
        wait_scheduled(one);
        read_skips(max_long(now() + 4, one.sof_cycle + pick(1, 60)), $sformatf("frame %0d of ES = %0d", k,
                                                                               sets[k].ES));
      end
    end
    settle(sent, "ES mixed back to back", 1);
    dmg_tb_log::check(plan.first_skips && plan.second_skips,
                      $sformatf("plan: split steps of processor 0 %0b and processor 1 %0b, both expected",
                                plan.first_skips, plan.second_skips));
    dmg_tb_log::check(env.es.split_steps[0] > 0 && env.es.split_steps[1] > 0,
                      $sformatf("model: %0d steps with processor 0 skipping and %0d with processor 1 skipping",
                                env.es.split_steps[0], env.es.split_steps[1]));
    dmg_tb_log::check(most_in_flight >= 3, $sformatf("at most %0d frames in flight, three expected", most_in_flight));
    sent.delete();

    // ES requested inside a frame: taken by the next frame only
    base.L = 48;
    for (int turn = 0; turn < 2; turn++) begin
      dmg_tb_set from = base.copy();
      dmg_tb_set to   = base.copy();
      from.ES = turn == 0 ? 0 : 1;
      to.ES   = 1 - from.ES;
      env.configure(from);
      carrier = frame(from, DATA_CODEWORD, 0, 1);
      env.send(carrier);
      env.took(from);
      sent.push_back(carrier);
      env.wait_started(carrier);
      env.configure(to, 0);
      apply_at = max_long(now() + 4, carrier.sof_cycle + pick(12, 20) * from.P + pick(0, from.P - 1));
      env.apply_dec(apply_at);
      env.expect_reg(REG_DEC_ACTIVE, from.active_word(), '1, "ES of the frame in progress");
      one = frame(to, DATA_CODEWORD);
      env.send(one);
      env.took(to);
      sent.push_back(one);
      wait_scheduled(one);
      dmg_tb_log::check(one.fate == FATE_ACCEPTED && one.sof_cycle == carrier.sof_cycle + longint'(from.L) * from.P,
                        $sformatf("frame after an ES change starts at cycle %0d, %s", one.sof_cycle,
                                  one.fate.name()));
      env.expect_reg(REG_DEC_ACTIVE, to.active_word(), '1, "ES taken at the frame boundary", one.sof_cycle + 4);
      settle(sent, $sformatf("ES %0d to %0d inside a frame", from.ES, to.ES), to.ES != 0 || from.ES != 0 ? 1 : 0);
      sent.delete();
    end
    encode('{sets[0], sets[1]}, 1, "encoder at ES = 1 and ES = 0");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_zero: posteriors of 0 keep row blocks awake
// -----------------------------------------------------------------------------
// A channel value of 0 in the parity column of position t is read by row
// block t in its first visit, whose read flag is then unsatisfied, so its
// neighbours lose their bits. Row blocks reading a 0 never settle on it.
class dmg_t_es_zero extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_zero", env);
  endfunction

  task body();
    int          w_most;
    dmg_tb_set   wide;
    dmg_tb_set   deep;
    dmg_tb_frame sent[$];
    dmg_tb_frame one;
    int          every[$];
    int          single[$];
    env.budget = 100_000;
    start_es();
    w_most = dmg_tb_set::w_most;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // A zero in every position
    wide = es_set(w_most, 2, 16, 24, 1);
    for (int t = 0; t < wide.L; t++) every.push_back(t);
    env.configure(wide);
    one = zeroed(wide, every);
    one.after_idle = 1;
    env.line.send(one);
    sent.push_back(one);
    env.took(wide);
    settle(sent, "a zero in every position, I = 2");
    dmg_tb_log::check(env.es.count(dmg_tb_coverage::ES_LOST_READ) > 0, "model: no bit lost to a read of a 0");
    sent.delete();

    // Random information with one zero posterior, at I = 2 and at I = 4
    deep = es_set(8, 4, fit_p(8, 4), 20, 1);
    single.push_back(pick(1, wide.L - 2));
    one = zeroed(wide, single);
    env.line.send(one);
    sent.push_back(one);
    sent.push_back(frame(wide, DATA_CODEWORD));
    env.send(sent[1]);
    settle(sent, "one zero posterior, I = 2");
    dmg_tb_log::check(caused(dmg_tb_coverage::ES_LOST_READ, single[0], -1) > 0,
                      $sformatf("model: no bit lost to the read of a 0 by row block %0d", single[0]));
    sent.delete();

    env.configure(deep);
    single.delete();
    single.push_back(pick(1, deep.L - 2));
    single.push_back(pick(1, deep.L - 2));
    one = zeroed(deep, single);
    one.after_idle = 1;
    env.line.send(one);
    sent.push_back(one);
    env.took(deep);
    settle(sent, "zero posteriors, I = 4");
    dmg_tb_log::check(env.es.probe_wrong == 0, $sformatf("%0d issues against the probe were wrong", env.es.probe_wrong));
    encode('{deep}, 1, "encoder at ES = 1, I = 4");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_flip: read signs satisfied, a write-back changes a hard decision
// -----------------------------------------------------------------------------
// Candidate frames run on a model of their own, outside the design, until one
// has a visit whose read is satisfied while its write-back changes a hard
// decision. That visit disturbs, so its row block and the neighbours lose
// their bits. The frame found is then sent to the design with ES = 1.
class dmg_t_es_flip extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_flip", env);
  endfunction

  // One line beat of a frame into the probe model
  static function void tick_beat(dmg_model probe, bit valid, bit [LINE_WIDTH-1:0] data, bit [1:0] user, bit last);
    probe.tick(1'b1, valid, data, user, last, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0, '0, 1'b0);
  endfunction

  // Bits lost to a visit of satisfied read whose write-back flipped a decision
  static function int flips_of(dmg_model model);
    int flips = 0;
    for (int k = 0; k < dmg_tb_es_model::events(model); k++) begin
      dmg_es_event one = dmg_tb_es_model::event_at(model, k);
      if (dmg_tb_es_model::event_kind(one) == dmg_tb_coverage::ES_LOST_CHANGED && one.flip) flips++;
    end
    return flips;
  endfunction

  // Runs the frame alone on a fresh model and counts the flip events
  function int probe_frame(dmg_tb_frame one);
    dmg_model probe = new(0, dmg_tb_set::rows);
    int       q     = one.set.quarters();
    int       flips;
    for (int k = 0; k < 3; k++)
      probe.tick(1'b0, 1'b0, '0, '0, 1'b0, 1'b0, 1'b0, 1'b0, '0, '0, '0, 1'b0, '0, 1'b0);
    probe.applied = one.set.model_cfg();
    probe.shown_active = one.set.model_cfg();
    for (int t = 0; t < one.L(); t++)
      for (int k = 0; k < one.P(); k++) begin
        bit [LINE_WIDTH-1:0] data = '0;
        bit                  valid = k < line_beats(q) && !(one.set.is_tail(t) && k < tail_beat(q));
        if (valid)
          for (int i = 0; i < LANES; i++) data[6 * i +: 6] = 6'(one.llr[t * BITS + beat_bit(k, q, i)]);
        tick_beat(probe, valid, data, {1'b0, t == 0 && k == 0}, valid && t == one.L() - 1 && k == line_beats(q) - 1);
      end
    while (!probe.idle) tick_beat(probe, 1'b0, '0, '0, 1'b0);
    flips = flips_of(probe);
    return flips;
  endfunction

  // A codeword of the all-zero table, every lane alike, strong everywhere but
  // a few weak or wrong bits around one position
  function dmg_tb_frame candidate(dmg_tb_set set);
    dmg_tb_frame one    = frame(set, DATA_RANDOM);
    int          centre = pick(3, set.L - set.tails() - 2);
    env.stimulus.fill(one);
    foreach (one.llr[n]) one.llr[n] = 8'sd20;
    for (int t = centre - 1; t <= centre + 1; t++)
      for (int c = 0; c < COLS; c++) begin
        int value = pick(0, 2) == 0 ? 20 : pick(-4, 5);
        for (int r = 0; r < set.Z; r++) one.llr[t * BITS + c * set.Z + r] = byte'(value);
      end
    return one;
  endfunction

  task body();
    dmg_tb_set   set;
    dmg_tb_frame found;
    dmg_tb_frame sent[$];
    int          tries = plusarg("TRIES", 400);
    int          tried;
    int          flips;
    env.budget = 60_000;
    start_es();
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    set = es_set(4, 8, fit_p(4, 8), 16, 1);
    set.T = 1;
    set.fill(TABLE_ZERO);
    for (tried = 1; tried <= tries && found == null; tried++) begin
      dmg_tb_frame one = candidate(set);
      flips = probe_frame(one);
      if (flips > 0) found = one;
    end
    if (found == null) begin
      dmg_tb_log::fail($sformatf("no candidate of %0d had a write-back flip in a visit of satisfied reads", tries));
      return;
    end
    dmg_tb_log::note($sformatf("candidate %0d has %0d bits lost to visits of satisfied reads with a flip", tried - 1,
                               flips));

    env.configure(set);
    found.after_idle = 1;
    env.line.send(found);
    sent.push_back(found);
    env.took(set);
    settle(sent, "flip after satisfied reads");
    dmg_tb_log::check(flips_of(env.scoreboard.model) == flips,
                      $sformatf("model: %0d bits lost to flips of satisfied reads on the line, %0d on the probe",
                                flips_of(env.scoreboard.model), flips));
    dmg_tb_log::check(env.es.probe_wrong == 0, $sformatf("%0d issues against the probe were wrong", env.es.probe_wrong));
    encode('{set}, 1, "encoder on the all-zero table at ES = 1");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_wake: a settled row block next to an unsatisfied check wakes
// -----------------------------------------------------------------------------
// A saturated codeword with one parity bit of position x at -31 against the
// sign of the codeword. The first visit of row block x reads it unsatisfied
// and moves it to -1, a change of magnitude alone, yet row blocks x - 3 to
// x - 1 lose their bits and run issues that the clean frame skips. With -30
// that visit writes exactly 0.
class dmg_t_es_wake extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_wake", env);
  endfunction

  task body();
    dmg_tb_set   set;
    dmg_tb_frame clean;
    dmg_tb_frame one;
    dmg_tb_frame sent[$];
    int          x;
    env.budget = 100_000;
    start_es();
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);
    set = es_set(8, 2, 16, 32, 1);

    // The clean frame gives the skips of every row block
    env.configure(set);
    clean = frame(set, DATA_SATURATED, 0, 1);
    env.send(clean);
    sent.push_back(clean);
    env.took(set);
    settle(sent, "clean frame", 1);
    expect_rows(clean, 0, 0, -1, "clean frame");
    sent.delete();

    // Magnitudes alone, then a write of exactly 0
    for (int turn = 0; turn < 2; turn++) begin
      int magnitude = turn == 0 ? 31 : 30;
      x   = pick(8, set.L - 8);
      one = send_wrong_bit(set, x, pick(0, set.Z - 1), magnitude);
      sent.push_back(one);
      settle(sent, $sformatf("a parity bit at %0d against the codeword at position %0d", magnitude, x));
      sent.delete();
      for (int t = x - 3; t < x; t++) begin
        int woken = env.es.row_skips.exists(one.id) && env.es.row_skips[one.id].exists(t) ?
                    env.es.row_skips[one.id][t] : 0;
        dmg_tb_log::check(woken < plan.row_skips[clean.id][t],
                          $sformatf("row block %0d beside an unsatisfied check at %0d skipped %0d times in the model, %0d in the clean frame",
                                    t, x, woken, plan.row_skips[clean.id][t]));
      end
      if (turn == 0)
        dmg_tb_log::check(caused(dmg_tb_coverage::ES_LOST_READ, x, -1) > 0,
                          $sformatf("model: no bit lost to a read of row block %0d", x));
      else
        dmg_tb_log::check(caused(dmg_tb_coverage::ES_LOST_ZERO, x, -1) > 0,
                          $sformatf("model: no bit lost to a write of 0 by row block %0d", x));
    end
    dmg_tb_log::check(env.es.probe_wrong == 0, $sformatf("%0d issues against the probe were wrong", env.es.probe_wrong));
    encode('{set}, 1, "encoder at ES = 1");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_pending: a pair partner changes a decision before its flags are known
// -----------------------------------------------------------------------------
// A saturated codeword with one parity bit of position x weak and wrong. In
// slot x + 1 row block x - 1 is settled and skips pass 0, while its pair
// partner x makes its first visit and flips that bit. Row block x - 1 reads
// the flipped bit in pass 1, five cycles later, one cycle before the flags
// of x are known, so the pending term must refuse the skip. Noisy frames at
// I = 8 follow.
class dmg_t_es_pending extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_pending", env);
  endfunction

  task body();
    int          noisy = plusarg("FRAMES", 4);
    dmg_tb_set   set;
    dmg_tb_set   deep;
    dmg_tb_frame one;
    dmg_tb_frame sent[$];
    int          found;
    env.budget = 100_000;
    start_es();
    if (!pair_build()) return;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // The refused skip and the loss that follows it, with the flip
    set = es_set(8, 2, 16, 32, 1);
    env.configure(set);
    for (int turn = 0; turn < 2; turn++) begin
      int     x       = pick(8, set.L - 8);
      int     refused = 0;
      int     lost    = 0;
      one = send_wrong_bit(set, x, pick(0, set.Z - 1), 2);
      sent.push_back(one);
      if (turn == 0) env.took(set);
      settle(sent, $sformatf("a weak wrong parity bit at position %0d", x));
      sent.delete();
      foreach (env.es.seen[n]) begin
        dmg_es_event e = env.es.seen[n];
        if (dmg_tb_es_model::event_kind(e) != dmg_tb_coverage::ES_REFUSED || e.row != x - 1 || e.other != x) continue;
        refused++;
        lost += caused(dmg_tb_coverage::ES_LOST_READ, x, e.visit, 1) + caused(dmg_tb_coverage::ES_LOST_CHANGED, x,
                                                                              e.visit, 1);
      end
      dmg_tb_log::check(refused > 0, $sformatf("model: no skip of row block %0d refused for its partner %0d", x - 1, x));
      dmg_tb_log::check(lost > 0, $sformatf("model: the visit of row block %0d pending at a refusal flipped no decision",
                                            x));
    end
    dmg_tb_log::check(env.es.probe_wrong == 0, $sformatf("%0d issues against the probe were wrong", env.es.probe_wrong));

    // Noisy frames at I = 8 on a random table
    if (noisy > 0 && !env.stimulus.has_noise()) dmg_tb_log::fail("noisy frames of t_es_pending need +CASES=file[,file]");
    deep = es_set(8, 8, fit_p(8, 8), 16, 1);
    deep.fill(TABLE_RANDOM);
    if (env.stimulus.has_noise())
      for (int n = 0; n < noisy; n++) begin
        one = frame(deep, DATA_NOISY, 0, n == 0);
        if (n == 0) env.configure(deep);
        env.budget += dmg_tb_env::cost(deep, 1);
        env.send(one);
        sent.push_back(one);
      end
    env.took(deep);
    settle(sent, $sformatf("%0d noisy frames at I = 8", noisy));
    found = int'(env.es.count(dmg_tb_coverage::ES_GAIN));
    dmg_tb_log::check(found > 0, "model: no settled bit gained");
    encode('{deep}, 1, "encoder at ES = 1, I = 8");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_reset: reset in mid-traffic with ES = 1
// -----------------------------------------------------------------------------
class dmg_t_es_reset extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   wide;
    dmg_tb_frame one;
    dmg_tb_frame two;
    dmg_tb_frame sent[$];
    longint      cut;
    int          hold;
    env.budget = 120_000;
    start_es();
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);
    wide = es_set(dmg_tb_set::w_most, 2, 16, 24, 1);

    // Mid-frame with skips counted, an access phase in the first cycle after
    // reset whose setup phase fell in reset
    env.configure(wide);
    env.send(frame(wide, DATA_CODEWORD, 0, 1));
    one = frame(wide, DATA_CODEWORD);
    env.send(one);
    env.send(frame(wide, DATA_CODEWORD));
    env.took(wide);
    env.wait_started(one);
    read_skips(now() + pick(4, 60), "before the reset");
    env.wait_cycle(one.sof_cycle + pick(1, wide.L * wide.P - 1));
    hold = pick(1, 5);
    cut  = now();
    fork
      env.reset(hold, 0);
      env.expect_reg(REG_CNT_SKIP, 32'h0, '1, "access phase in the first cycle after reset, set up in reset",
                     cut + hold);
    join
    env.es_used = 1;
    dmg_tb_log::check(env.apb.last_access == cut + hold,
                      $sformatf("access phase at cycle %0d, reset released at %0d", env.apb.last_access, cut + hold));
    env.expect_reg(REG_CNT_SKIP, 0, '1, "CNT_SKIP after reset");
    env.expect_reg(REG_CFG_ES, 0, '1, "CFG_ES after reset");
    env.expect_reg(REG_DEC_ACTIVE, shipped.active_word(), '1, "DEC_ACTIVE after reset");

    // ES restored, traffic again
    env.configure(wide);
    one = frame(wide, DATA_CODEWORD, 0, 1);
    env.send(one);
    sent.push_back(one);
    env.took(wide);
    settle(sent, "ES = 1 after a reset in mid-frame", 1);
    sent.delete();

    // A start of frame and a CFG_ES write set up in the first cycle after a
    // reset in mid-traffic
    env.send(frame(wide, DATA_CODEWORD, 0, 1));
    env.cycles(pick(40, wide.L * wide.P - 20));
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
      env.write(REG_CFG_ES, 32'h1, 4'hF, cut + hold + 1);
    join
    env.es_used   = 1;
    env.shadow_es = 1;
    env.took(shipped);
    sent.push_back(two);
    settle(sent, "start of frame in the first cycle after reset");
    dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                      $sformatf("start of frame at cycle %0d %s, reset released at %0d", two.sof_cycle,
                                two.fate.name(), cut + hold));
    env.expect_reg(REG_CFG_ES, 1, '1, "CFG_ES written in the first cycle after reset");
    env.expect_reg(REG_DEC_ACTIVE, shipped.active_word(), '1, "the frame took no set");
    sent.delete();

    // The written ES applied with W = W_MAX once more
    send_set(wide, 2, DATA_CODEWORD, sent);
    settle(sent, "ES = 1 after the resets", 1);
    encode('{wide}, 1, "encoder at ES = 1 after the resets");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_es_regs: CFG_ES, ES in DEC_ACTIVE and ENC_ACTIVE, CNT_SKIP and VERSION
// -----------------------------------------------------------------------------
class dmg_t_es_regs extends dmg_tb_es_test;
  function new(dmg_tb_env env);
    super.new("t_es_regs", env);
  endfunction

  task body();
    dmg_tb_set   wide;
    dmg_tb_frame one;
    dmg_tb_frame sent[$];
    longint      lands;
    longint      last;
    bit [31:0]   data;
    env.budget = 60_000;
    start_es();
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // Reset values, one bit of field, strobes, VERSION
    env.expect_reg(REG_CFG_ES, 0, '1, "CFG_ES after reset");
    env.expect_reg(REG_CNT_SKIP, 0, '1, "CNT_SKIP after reset");
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION");
    env.write(REG_CFG_ES, '1);
    env.expect_reg(REG_CFG_ES, 1, '1, "CFG_ES after writing ones");
    env.write(REG_CFG_ES, 32'h0000_0100);
    env.expect_reg(REG_CFG_ES, 0, '1, "CFG_ES after writing bit 8 alone");
    env.write(REG_CFG_ES, 32'hFFFF_FFFF, 4'b1110);
    env.expect_reg(REG_CFG_ES, 0, '1, "CFG_ES after a write without byte 0");
    env.write(REG_CFG_ES, 32'h1, 4'b0001);
    env.expect_reg(REG_CFG_ES, 1, '1, "CFG_ES after a byte 0 write");
    env.write(REG_CFG_ES, 0);
    env.write(REG_CNT_SKIP, '1);
    env.expect_reg(REG_CNT_SKIP, 0, '1, "CNT_SKIP after a clearing write while idle");

    // ES in DEC_ACTIVE once a frame took the set, and no interrupt from skips
    wide = es_set(dmg_tb_set::w_most, 2, 16, 20, 1);
    env.write(REG_IRQ_ENABLE, 32'h3F);
    send_set(wide, 1, DATA_CODEWORD, sent);
    one = sent[0];
    wait_scheduled(one);
    env.expect_reg(REG_DEC_ACTIVE, wide.active_word(), '1, "DEC_ACTIVE with ES", one.sof_cycle + 4);
    env.write(REG_IRQ_STATUS, 32'h3F);

    // A clearing write one cycle before, with and after the cycle in which an
    // increment lands, three cycles after its issue. Only the one frame is on
    // the grid, so its skips are known once it is scheduled.
    plan.finish_grid();
    last = -1;
    for (int offset = -1; offset <= 1; offset++) begin
      longint access;
      longint read_at;
      longint landed = 0;
      int     n      = 0;
      while (n < plan.skip_cycles.size() && plan.skip_cycles[n] + 3 < now() + 20) n++;
      if (n >= plan.skip_cycles.size()) begin
        dmg_tb_log::fail("plan: no skip left for the clearing writes");
        break;
      end
      lands   = plan.skip_cycles[n] + 3;
      access  = lands - 1 + offset;
      read_at = lands + 2;
      env.write(REG_CNT_SKIP, 0, 4'h0, access);
      env.read(REG_CNT_SKIP, data, 0, read_at);
      foreach (plan.skip_cycles[k])
        if (plan.skip_cycles[k] + 3 >= access + 1 && plan.skip_cycles[k] + 3 <= read_at) landed++;
      dmg_tb_log::check(data == 32'(landed),
                        $sformatf("CNT_SKIP %0d after a clearing write %0d cycles from an increment, %0d expected",
                                  data, offset, landed));
      last = access;
    end
    env.wait_quiet();
    if (last >= 0) begin
      longint kept = 0;
      foreach (plan.skip_cycles[k]) if (plan.skip_cycles[k] + 3 >= last + 1) kept++;
      plan.skipped = kept;
    end
    settle(sent, "clearing writes against increments");
    env.expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after skips");
    dmg_tb_log::check(env.ctl.irq === 1'b0, "irq high after skips, which have no interrupt bit");
    env.write(REG_IRQ_ENABLE, 0);

    // ENC_ACTIVE carries ES of the encoder set on variant A
    encode('{wide}, 1, "encoder set with ES = 1");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_es_test(string name, dmg_tb_env env);
  dmg_t_es_clean    clean;
  dmg_t_es_entering entering;
  dmg_t_es_mixed    mixed;
  dmg_t_es_zero     zero;
  dmg_t_es_flip     flip;
  dmg_t_es_wake     wake;
  dmg_t_es_pending  pending;
  dmg_t_es_reset    reset;
  dmg_t_es_regs     regs;
  case (name)
    "t_es_clean":    begin clean    = new(env); return clean;    end
    "t_es_entering": begin entering = new(env); return entering; end
    "t_es_mixed":    begin mixed    = new(env); return mixed;    end
    "t_es_zero":     begin zero     = new(env); return zero;     end
    "t_es_flip":     begin flip     = new(env); return flip;     end
    "t_es_wake":     begin wake     = new(env); return wake;     end
    "t_es_pending":  begin pending  = new(env); return pending;  end
    "t_es_reset":    begin reset    = new(env); return reset;    end
    "t_es_regs":     begin regs     = new(env); return regs;     end
    default:         return make_punct_test(name, env);
  endcase
endfunction
