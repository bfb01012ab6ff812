// =============================================================================
// dmg_tb_tests_j.svh : directed tests of the protograph field J
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_j_test extends dmg_tb_extra_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // A (3,6) set on the recommended table with the given W, I, P and L
  function dmg_tb_set three(int w, int i, int p, int l);
    dmg_tb_set set = new();
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.recommended_j3();
    if (set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    return set;
  endfunction

  function dmg_tb_set with_j(dmg_tb_set from, int j, table_kind_e kind = TABLE_RANDOM);
    dmg_tb_set set = from.copy();
    set.J = j;
    set.fill(kind);
    return set;
  endfunction

  // A frame filled now, so that its channel values can be edited before it is queued
  function dmg_tb_frame filled(dmg_tb_set set, data_kind_e data, int gap_slots = 0, bit after_idle = 0);
    dmg_tb_frame one = frame(set, data, gap_slots, after_idle);
    env.stimulus.fill(one);
    return one;
  endfunction

  // Every channel value of positions first to last set to value
  static function void flatten(dmg_tb_frame one, int first, int last, int value);
    for (int k = first * BITS; k < (last + 1) * BITS; k++) one.llr[k] = byte'(value);
  endfunction

  // UNSAT counters of clean frames, which no check of any row block may flag
  task expect_no_unsat(string what);
    bit [31:0] data;
    env.read(REG_CNT_UNSAT, data);
    dmg_tb_log::check(data == 0, $sformatf("%s: CNT_UNSAT %0d on clean codewords", what, data));
    env.read(REG_CNT_UNSAT_POS, data);
    dmg_tb_log::check(data == 0, $sformatf("%s: CNT_UNSAT_POS %0d on clean codewords", what, data));
  endtask

  // DEC_ACTIVE once a scheduled frame has taken its set
  task expect_taken(dmg_tb_frame one, string what);
    wait_scheduled(one);
    dmg_tb_log::check(one.fate == FATE_ACCEPTED, $sformatf("%s: frame %s", what, one.fate.name()));
    env.expect_reg(REG_DEC_ACTIVE, one.set.active_word(), '1, what, one.sof_cycle + 2 * one.P());
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_change: APPLY_DEC of another J in mid-frame, taken at the next frame
// -----------------------------------------------------------------------------
class dmg_t_j_change extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_change", env);
  endfunction

  // A carrier frame of the running set, APPLY_DEC of the next set at a random
  // cycle inside it, then two frames of the next set after the given gap
  task change(dmg_tb_set from, dmg_tb_set to, int gap_slots, string what);
    dmg_tb_frame carrier;
    dmg_tb_frame taker;
    longint      cycle;
    carrier = frame(from, env.any_data());
    env.send(carrier);
    env.configure(to, 0);
    env.wait_started(carrier);
    cycle = carrier.sof_cycle + pick(1, from.L * from.P - 24);
    if (cycle > now() + 2) env.apply_dec(cycle);
    else env.apply_dec();
    env.expect_status(STATUS_OK, 1, {what, ": pending inside the carrier frame"});
    env.expect_reg(REG_DEC_ACTIVE, from.active_word(), '1, {what, ": set kept inside the carrier frame"});
    dmg_tb_log::check(now() < carrier.sof_cycle + longint'(from.L) * from.P,
                      $sformatf("%s: APPLY and reads ran past the carrier frame", what));
    taker = frame(to, env.any_data(), gap_slots);
    env.send(taker);
    env.send(frame(to, DATA_CODEWORD));
    env.took(to);
    expect_taken(taker, {what, ": set taken at the next start of frame"});
    env.wait_quiet();
    dmg_tb_log::check(env.line.recon_expected == 0, $sformatf("%s: a frame was lost in the plan", what));
    env.check_counters(what);
  endtask

  task body();
    dmg_tb_set four = fixed(5, 2, 20, 24, TABLE_SHIPPED);
    dmg_tb_set j3   = three(5, 2, 20, 24);
    dmg_tb_set next;
    env.budget = 40 * dmg_tb_env::cost(four, 3) + 20_000;
    env.apb.max_idle = 1;
    env.reset();
    env.configure(four);
    env.send(frame(four, DATA_CODEWORD, 0, 1));
    env.took(four);

    change(four, j3, 0, "J 4 to 3 back to back");
    change(j3, four, 0, "J 3 to 4 back to back");
    change(four, j3, 2, "J 4 to 3 after two empty slots");
    change(j3, four, 1, "J 3 to 4 after one empty slot");

    // J alone, every other field and the table kept
    next = four.copy();
    next.J = 3;
    change(four, next, 0, "J alone 4 to 3");
    four = next.copy();
    four.J = 4;
    change(next, four, 0, "J alone 3 to 4");

    // J with L, I and T moving as well
    next = with_j(four, 3);
    next.L = 17;
    next.I = 1;
    next.T = pick(1, T_MAX);
    change(four, next, 0, "J, L, I and T 4 to 3");
    four   = with_j(next, 4);
    four.L = 24;
    four.I = 2;
    four.T = 4;
    change(next, four, 0, "J, L, I and T 3 to 4");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_back_to_back: (4,8), (3,6), (4,8), (3,6), (4,8) frames with no gap
// -----------------------------------------------------------------------------
class dmg_t_j_back_to_back extends dmg_tb_j_test;
  localparam int FRAMES = 5;

  function new(dmg_tb_env env);
    super.new("t_j_back_to_back", env);
  endfunction

  task body();
    dmg_tb_set   sets[FRAMES];
    dmg_tb_frame frames[FRAMES];
    longint      applied_at[FRAMES];
    dmg_tb_set   four = fixed(8, 2, 16, 16, TABLE_SHIPPED);
    env.budget = 8 * dmg_tb_env::cost(four, FRAMES) + 10_000;
    env.apb.max_idle = 0;
    env.reset();

    foreach (sets[k]) begin
      if (k % 2 == 1) sets[k] = three(8, 2, 16, 16);
      else sets[k] = k == 0 ? four : with_j(four, 4);
    end

    // Every T at one J or the other, the (3,6) frame of T = 4 on a random table
    sets[2].T = 1;
    sets[3].fill(TABLE_RANDOM);
    sets[3].T = 4;
    sets[4].T = 2;

    // The first set applied while idle, each next one inside the frame before
    env.configure(sets[0]);
    foreach (frames[k]) begin
      frames[k] = frame(sets[k], k == 0 ? DATA_CODEWORD : env.any_data());
      env.send(frames[k]);
    end
    env.took(sets[0]);
    for (int k = 1; k < FRAMES; k++) begin
      env.configure(sets[k], 0);
      env.wait_started(frames[k - 1]);
      env.apply_dec();
      applied_at[k] = env.apb.last_access;
      env.took(sets[k]);
      env.expect_reg(REG_DEC_ACTIVE, sets[k - 1].active_word(), '1,
                     $sformatf("frame %0d of J = %0d running", k - 1, sets[k - 1].J));
    end
    env.wait_quiet();

    foreach (frames[k]) begin
      dmg_tb_log::check(frames[k].fate == FATE_ACCEPTED,
                        $sformatf("frame %0d of J = %0d %s", k, sets[k].J, frames[k].fate.name()));
      if (k > 0) begin
        dmg_tb_log::check(frames[k].sof_cycle == frames[k - 1].sof_cycle + longint'(16) * 16,
                          $sformatf("frame %0d starts %0d cycles after frame %0d, back to back expected", k,
                                    frames[k].sof_cycle - frames[k - 1].sof_cycle, k - 1));
        dmg_tb_log::check(applied_at[k] > frames[k - 1].sof_cycle && applied_at[k] < frames[k].sof_cycle,
                          $sformatf("APPLY of frame %0d at cycle %0d, outside frame %0d (%0d to %0d)", k,
                                    applied_at[k], k - 1, frames[k - 1].sof_cycle, frames[k].sof_cycle));
      end
    end
    dmg_tb_log::check(env.latency.emitted == FRAMES * 16,
                      $sformatf("%0d positions emitted, %0d sent", env.latency.emitted, FRAMES * 16));
    env.expect_reg(REG_DEC_ACTIVE, sets[FRAMES - 1].active_word(), '1, "set of the last frame");
    env.check_counters("J alternating back to back");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_tails: (3,6) tails at L = 16 and 512, with cadence errors next to them
// -----------------------------------------------------------------------------
class dmg_t_j_tails extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_tails", env);
  endfunction

  task body();
    dmg_tb_set   short_set = three(6, 2, 16, 16);
    dmg_tb_set   long_set  = three(6, 2, 16, 512);
    dmg_tb_frame one;
    int          L         = short_set.L;
    env.budget = dmg_tb_env::cost(short_set, 12) + dmg_tb_env::cost(long_set, 3) + 20_000;
    env.reset();

    // Clean and saturated codewords: exact latency of both tail positions
    env.configure(short_set);
    env.send(frame(short_set, DATA_CODEWORD, 0, 1));
    env.send(frame(short_set, DATA_SATURATED));
    env.send(frame(short_set, DATA_CODEWORD));
    env.took(short_set);
    env.wait_quiet();
    expect_no_unsat("L = 16");
    env.check_counters("(3,6) tails at L = 16");

    // Position L-3 carries information at J = 3, so its first eight beats are
    // due; a beat before cycle 8 of L-2 or L-1 is early
    one = frame(short_set, DATA_CODEWORD);
    one.errors.push_back(error(ERR_MISSING_BEAT, L - 3, pick(0, 7)));
    env.send(one);
    one = frame(short_set, DATA_CODEWORD);
    one.errors.push_back(error(ERR_TAIL_EARLY, L - 2, pick(0, 7)));
    env.send(one);
    one = frame(short_set, DATA_CODEWORD);
    one.errors.push_back(error(ERR_TAIL_EARLY, L - 1, pick(0, 7)));
    env.send(one);
    one = frame(short_set, DATA_RANDOM);
    one.errors.push_back(error(ERR_TLAST_EARLY, L - 2, pick(8, 15)));
    env.send(one);
    env.send(frame(short_set, DATA_CODEWORD));
    env.wait_quiet();
    env.check_counters("(3,6) tail cadence errors");

    // Longest frame, back to back from the short set, L alone moving
    env.configure(long_set, 0);
    one = frame(short_set, DATA_CODEWORD);
    env.send(one);
    env.wait_started(one);
    env.apply_dec();
    env.send(frame(long_set, DATA_CODEWORD));
    env.send(frame(long_set, env.any_data()));
    env.took(long_set);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE_L, long_set.active_length(), '1, "L = 512 taken");
    env.check_counters("(3,6) tails at L = 512");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_first_blocks: row blocks 0 and 1 of (3,6) frames, degree 2 and 4
// -----------------------------------------------------------------------------
class dmg_t_j_first_blocks extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_first_blocks", env);
  endfunction

  // A codeword whose first three positions carry flipped signs, weak values
  // or random values, so that the checks of the short row blocks decide them
  function dmg_tb_frame disturbed(dmg_tb_set set, int style);
    dmg_tb_frame one = filled(set, DATA_CODEWORD);
    for (int k = 0; k < 3 * BITS; k++) begin
      case (style)
        0: if (pick(0, 15) == 0) one.llr[k] = dmg_tb_stimulus::signed_value(int'(one.llr[k]), 1);
        1: if (pick(0, 3) == 0) one.llr[k] = byte'(one.llr[k] < 0 ? -1 : 1);
        2: one.llr[k] = byte'(pick(-32, 31));
        default: if (k < BITS) one.llr[k] = 0;
      endcase
    end
    return one;
  endfunction

  task body();
    dmg_tb_set recommended = three(6, 2, 16, 16);
    dmg_tb_set random_set;
    env.budget = dmg_tb_env::cost(recommended, 20) + 20_000;
    env.reset();
    env.configure(recommended);
    env.took(recommended);

    // Clean codewords first: no check of any row block may be unsatisfied
    env.send(frame(recommended, DATA_CODEWORD, 0, 1));
    env.send(frame(recommended, DATA_CODEWORD));
    env.wait_quiet();
    expect_no_unsat("clean (3,6) codewords");
    env.check_counters("clean (3,6) codewords");

    // Disturbed first positions, back to back
    for (int style = 0; style < 4; style++) env.line.send(disturbed(recommended, style));
    env.wait_quiet();
    env.check_counters("first positions disturbed, recommended table");

    // The same on random tables, and with I = 1 for the fewest issues
    random_set = with_j(recommended, 3);
    random_set.L = 20;
    env.configure(random_set);
    env.took(random_set);
    for (int style = 0; style < 4; style++) env.line.send(disturbed(random_set, style));
    random_set = with_j(recommended, 3);
    random_set.I = 1;
    random_set.T = 1;
    env.configure(random_set, 0);
    env.wait_sent();
    env.apply_dec();
    env.took(random_set);
    for (int style = 0; style < 4; style++) env.line.send(disturbed(random_set, style));
    env.wait_quiet();
    env.check_counters("first positions disturbed, random tables");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_shifts: shifts 0 and M-1 and all-equal tables at J = 3, T = 1 to 4
// -----------------------------------------------------------------------------
class dmg_t_j_shifts extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_shifts", env);
  endfunction

  task body();
    table_kind_e kinds[T_MAX] = '{TABLE_ZERO, TABLE_TOP, TABLE_EQUAL, TABLE_EQUAL};
    dmg_tb_set   base     = three(5, 2, 20, 16);
    dmg_tb_set   set;
    dmg_tb_frame last;
    env.budget = 20 * dmg_tb_env::cost(base, 3) + 20_000;
    env.reset();
    foreach (kinds[k]) begin
      set   = with_j(base, 3, kinds[k]);
      set.T = k + 1;
      set.L = pick(16, 24);
      if (last != null) env.wait_started(last);
      env.configure(set);
      env.send(frame(set, DATA_CODEWORD, 0, k == 0));
      env.send(frame(set, DATA_SATURATED));
      last = frame(set, k % 2 == 0 ? DATA_RANDOM : DATA_ZERO);
      env.send(last);
      env.took(set);
    end
    env.wait_quiet();
    env.check_counters("(3,6) shift corners");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_llr: all-saturated and all-zero channel values at J = 3
// -----------------------------------------------------------------------------
class dmg_t_j_llr extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_llr", env);
  endfunction

  task body();
    dmg_tb_set   set = three(8, 2, 16, 16);
    dmg_tb_frame one;
    env.budget = dmg_tb_env::cost(set, 16) + dmg_tb_env::cost(three(8, 2, 16, 64), 4) + 10_000;
    env.reset();
    env.configure(set);
    env.took(set);

    // Saturated codewords, then every value at +31, at -32 and at 0
    env.send(frame(set, DATA_SATURATED));
    env.send(frame(set, DATA_SATURATED));
    one = filled(set, DATA_CODEWORD);
    flatten(one, 0, set.L - 1, 31);
    env.line.send(one);
    one = filled(set, DATA_CODEWORD);
    flatten(one, 0, set.L - 1, -32);
    env.line.send(one);
    env.send(frame(set, DATA_ZERO));
    env.send(frame(set, DATA_ZERO));

    // Zero values in the first positions and the tails only, and saturated
    // values against the sign of a codeword
    one = filled(set, DATA_SATURATED);
    flatten(one, 0, 1, 0);
    flatten(one, set.L - 2, set.L - 1, 0);
    env.line.send(one);
    one = filled(set, DATA_SATURATED);
    foreach (one.llr[k]) if (pick(0, 31) == 0) one.llr[k] = one.llr[k] < 0 ? 8'sd31 : -8'sd32;
    env.line.send(one);
    env.wait_quiet();
    env.check_counters("(3,6) saturated and zero values");

    // The same at L = 64 on a random table
    set = with_j(three(8, 2, 16, 64), 3);
    env.configure(set);
    env.took(set);
    env.send(frame(set, DATA_SATURATED, 0, 1));
    env.send(frame(set, DATA_ZERO));
    one = filled(set, DATA_CODEWORD);
    flatten(one, 0, set.L - 1, -32);
    env.line.send(one);
    env.wait_quiet();
    env.check_counters("(3,6) saturated and zero values at L = 64");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_reset: reset under a (3,6) frame, then exact latency and accesses
// -----------------------------------------------------------------------------
class dmg_t_j_reset extends dmg_tb_j_test;
  function new(dmg_tb_env env);
    super.new("t_j_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   j3      = three(5, 2, 20, 24);
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      cut;
    longint      emitted_before;
    int          hold;
    env.budget = 12 * dmg_tb_env::cost(j3, 3) + 12 * dmg_tb_env::cost(shipped, 2) + 20_000;
    env.reset();

    // Reset inside the second (3,6) frame, a CFG_J read set up in the first
    // cycle after it
    env.configure(j3);
    env.send(frame(j3, DATA_CODEWORD, 0, 1));
    one = frame(j3, DATA_CODEWORD);
    env.send(one);
    env.took(j3);
    env.wait_started(one);
    env.wait_cycle(one.sof_cycle + pick(1, j3.L * j3.P - 1));
    hold = pick(1, 5);
    cut  = now();
    fork
      env.reset(hold, 0);
      env.expect_reg(REG_CFG_J, 4, '1, "CFG_J set up in the first cycle after reset", cut + hold + 1);
    join
    dmg_tb_log::check(env.apb.last_access == cut + hold + 1,
                      $sformatf("access phase at cycle %0d, reset released at %0d", env.apb.last_access,
                                cut + hold));
    env.expect_reg(REG_DEC_ACTIVE, shipped.active_word(), '1, "DEC_ACTIVE after reset");
    env.expect_status(STATUS_NONE, 0, "after reset");

    // (3,6) frames again, every position at its exact latency
    emitted_before = env.latency.emitted;
    env.configure(j3);
    env.send(frame(j3, DATA_CODEWORD, 0, 1));
    env.send(frame(j3, DATA_SATURATED));
    env.took(j3);
    env.wait_quiet();
    dmg_tb_log::check(env.latency.emitted - emitted_before == 2 * j3.L,
                      $sformatf("%0d positions out after reset, %0d sent", env.latency.emitted - emitted_before,
                                2 * j3.L));
    env.check_counters("(3,6) after reset");

    // Reset inside a (3,6) frame with a reset-set start of frame and a CFG_J
    // write set up in the first cycle after it, then (3,6) once idle
    one = frame(j3, DATA_CODEWORD);
    env.send(one);
    env.wait_started(one);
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
      env.write(REG_CFG_J, 32'h3, 4'hF, cut + hold + 1);
    join
    env.took(shipped);
    env.expect_reg(REG_CFG_J, 3, '1, "CFG_J written in the first cycle after reset");
    env.configure(j3, 0);
    env.apply_dec();
    env.send(frame(j3, DATA_CODEWORD, 0, 1));
    env.took(j3);
    env.wait_quiet();
    dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                      $sformatf("start of frame at cycle %0d %s, reset released at %0d", two.sof_cycle,
                                two.fate.name(), cut + hold));
    env.expect_reg(REG_DEC_ACTIVE, j3.active_word(), '1, "(3,6) set after the reset-set frame");
    env.check_counters("start of frame in the first cycle after reset");

    // On variant A, one whole frame of the background encoder traffic for the H check
    if (env.codec != null) begin
      longint checked = env.codec.coded.frames_checked;
      while (env.codec.coded.frames_checked == checked) env.cycles(1);
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_j_regs: CFG_J, the J_RANGE refusal and the J fields, both variants
// -----------------------------------------------------------------------------
class dmg_t_j_regs extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_j_regs", env);
  endfunction

  task read_write();
    bit [31:0] values[$] = '{32'h0, 32'h1, 32'h2, 32'h3, 32'h4, 32'h5, 32'h6, 32'h7, 32'hFFFF_FFFF,
                             32'h0000_0008, 32'h0000_000B, 32'hFFFF_FFF3};
    repeat (4) values.push_back($urandom());
    foreach (values[k]) begin
      env.write(REG_CFG_J, values[k]);
      env.expect_reg(REG_CFG_J, values[k] & 32'h7, '1, $sformatf("CFG_J after writing 0x%08h", values[k]));
    end

    // Byte strobes: only byte 0 holds the field
    env.write(REG_CFG_J, 32'h3);
    env.write(REG_CFG_J, 32'h4, 4'b0000);
    env.expect_reg(REG_CFG_J, 32'h3, '1, "CFG_J after a write without strobes");
    env.write(REG_CFG_J, 32'hFFFF_FF04, 4'b1110);
    env.expect_reg(REG_CFG_J, 32'h3, '1, "CFG_J after an upper bytes write");
    env.write(REG_CFG_J, 32'hFFFF_FF04, 4'b0001);
    env.expect_reg(REG_CFG_J, 32'h4, '1, "CFG_J after a low byte write");
  endtask

  // Sets that break one earlier rule as well as J, first failure reported
  task order();
    dmg_tb_set bad;
    int        rules[$] = '{STATUS_W_RANGE, STATUS_I_RANGE, STATUS_P_RANGE, STATUS_L_RANGE, STATUS_T_RANGE,
                            STATUS_FIT_SLOT, STATUS_FIT_WB};
    foreach (rules[k]) begin
      bad = new();
      bad.J = pick(0, 1) ? pick(0, 2) : pick(5, 7);
      case (rules[k])
        STATUS_W_RANGE:  bad.W = pick(0, 1) ? 3 : dmg_tb_set::w_most + 1;
        STATUS_I_RANGE:  bad.I = pick(0, 1) ? 0 : 9;
        STATUS_P_RANGE:  bad.P = pick(0, 1) ? 7 : 0;
        STATUS_L_RANGE:  bad.L = pick(0, 1) ? 15 : 513;
        STATUS_T_RANGE:  bad.T = pick(0, 1) ? 0 : 5;
        STATUS_FIT_SLOT: begin bad.W = dmg_tb_set::w_most; bad.I = 3; bad.P = 16; end
        default:         begin bad.W = 4; bad.I = 4; bad.P = 19; end
      endcase
      dmg_tb_log::check(bad.code() == rules[k],
                        $sformatf("plan: %s refuses with %0d, not %0d", bad.describe(), bad.code(), rules[k]));
      env.configure(bad);
      env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, 1 << EVENT_REFUSED, "REFUSED");
      env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
    end
  endtask

  task refusals();
    dmg_tb_set bad;
    dmg_tb_set good = three(6, 2, 20, 20);
    int        values[6] = '{0, 1, 2, 5, 6, 7};
    foreach (values[k]) begin
      bad   = env.applied.copy();
      bad.J = values[k];
      dmg_tb_log::check(bad.code() == STATUS_J_RANGE, $sformatf("plan: %s refuses with %0d", bad.describe(),
                                                                 bad.code()));
      env.configure(bad);
      env.expect_status(STATUS_J_RANGE, 0, $sformatf("APPLY_DEC with J = %0d", values[k]));
      env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, '1, "REFUSED after J_RANGE");
      env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
      env.expect_reg(REG_DEC_ACTIVE, env.applied.active_word(), '1, "DEC_ACTIVE after J_RANGE");
    end
    order();

    // A J_RANGE refusal keeps a pending (3,6) set, which the next frame takes
    env.configure(good);
    bad   = good.copy();
    bad.J = 5;
    env.configure(bad);
    env.expect_status(STATUS_J_RANGE, 1, "J_RANGE while a set is pending");
    env.send(frame(good, DATA_CODEWORD, 0, 1));
    env.took(good);
    env.wait_quiet();
    env.expect_reg(REG_DEC_ACTIVE, good.active_word(), '1, "pending (3,6) set taken");
    env.write(REG_IRQ_STATUS, '1);
    env.check_counters("J refusals");
  endtask

  // APPLY_ENC refuses J as APPLY_DEC does, and ENC_ACTIVE shows J
  task encoder();
    dmg_tb_set        shipped = new();
    dmg_tb_set        bad;
    dmg_tb_set        good = three(6, 2, 20, 20);
    dmg_tb_info_frame one;
    bit [31:0]        data;
    wait_boundary();
    bad   = good.copy();
    bad.J = pick(0, 1) ? pick(0, 2) : pick(5, 7);
    env.configure(bad, 0);
    env.write(REG_COMMAND, 32'h2);
    env.read(REG_STATUS, data);
    dmg_tb_log::check(data[STATUS_ENC_CODE +: 4] == 4'(STATUS_J_RANGE) && !data[STATUS_ENC_PENDING],
                      $sformatf("STATUS 0x%08h after APPLY_ENC with J = %0d", data, bad.J));
    env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
    bad.T = 0;
    env.configure(bad, 0);
    env.write(REG_COMMAND, 32'h3);
    env.read(REG_STATUS, data);
    dmg_tb_log::check(data[3:0] == 4'(STATUS_T_RANGE) && data[STATUS_ENC_CODE +: 4] == 4'(STATUS_T_RANGE),
                      $sformatf("STATUS 0x%08h after APPLY of both sides with T = 0 and J = %0d", data, bad.J));
    env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
    env.expect_reg(REG_ENC_ACTIVE, shipped.active_word(), '1, "ENC_ACTIVE after refusals");

    apply_encoder(good, 1);
    one = info_frame(good, INFO_RANDOM, 0, 10);
    codec.driver.send(one);
    wait_coded();
    expect_encoder(good, "(3,6) encoder set");
    dmg_tb_log::check(one.complete, "(3,6) information frame not coded");
    env.wait_quiet();
    check_encoder("J registers");
    env.check_counters("J registers, encoder");
  endtask

  function dmg_tb_set three(int w, int i, int p, int l);
    dmg_tb_set set = new();
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.recommended_j3();
    return set;
  endfunction

  task body();
    dmg_tb_set shipped = new();
    env.budget = 20 * first_frame(shipped) + 40_000;
    if (codec != null) codec.driver.background = 0;
    env.reset();
    env.capability();
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION");
    env.expect_reg(REG_CFG_J, 4, '1, "CFG_J after reset");
    env.expect_reg(REG_DEC_ACTIVE, 32'(4) << 12, 32'h7000, "DEC_ACTIVE J after reset");
    if (codec != null) env.expect_reg(REG_ENC_ACTIVE, 32'(4) << 12, 32'h7000, "ENC_ACTIVE J after reset");
    env.write(REG_VERSION, '1, 4'hF, -1, 1);
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION after a write");
    read_write();
    env.reset();
    env.expect_reg(REG_CFG_J, 4, '1, "CFG_J after a second reset");
    refusals();
    if (codec != null) encoder();
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_j_change: APPLY_ENC and APPLY_DEC of another J inside a frame
// -----------------------------------------------------------------------------
class dmg_t_codec_j_change extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_j_change", env);
  endfunction

  function dmg_tb_info_frame steady(dmg_tb_set set);
    dmg_tb_info_frame one = info_frame(set, pick(0, 3) == 0 ? INFO_WALKING : INFO_RANDOM, pick(0, M - 1), 10);
    one.lead_most = 2;
    return one;
  endfunction

  task body();
    dmg_tb_set        sets[5];
    dmg_tb_info_frame marked;
    dmg_tb_info_frame firsts[5];
    longint           compared;
    int               sent = 0;
    if (!variant_a_build()) return;
    sets[0] = draw(24, 20);
    sets[0].J = 4;
    for (int k = 1; k < 5; k++) begin
      sets[k] = sets[k - 1].copy();
      sets[k].J = k % 2 == 1 ? 3 : 4;
      sets[k].L = pick(16, 24);
      if (k == 1) begin
        sets[k].recommended_j3();
      end else begin
        sets[k].fill(TABLE_RANDOM);
        sets[k].T = pick(1, T_MAX);
      end
    end
    env.budget = first_frame(sets[0]) + 20_000;
    foreach (sets[k]) env.budget += longint'(3 + ENC_SLOTS + 1) * sets[k].L * sets[k].P;
    start_codec();
    env.write(REG_CTRL, 32'h7);
    codec.coded.loop = 1;
    compared = codec.hard.frames_compared;
    apply_encoder(sets[0], 1);

    // Each change is applied to both sides inside the last frame of the set
    // before, except the last, which waits for the coded output to go quiet
    foreach (sets[k]) begin
      if (k > 0) begin
        while (marked.sof < 0 || now() < marked.sof + 4) begin
          if (marked.lost) break;
          env.cycles(1);
        end
        if (k == 4) wait_coded();
        apply_encoder(sets[k], 1, k == 4);
        env.expect_reg(REG_ENC_ACTIVE, sets[k - 1].active_word(), '1,
                       $sformatf("ENC_ACTIVE kept inside the last frame of J = %0d", sets[k - 1].J));
      end
      for (int n = 0; n < 2; n++) begin
        dmg_tb_info_frame one = steady(sets[k]);
        if (n == 0) marked = one;
        codec.driver.send(one);
      end
      firsts[k] = marked;
      sent += 2;
    end
    wait_loop("J changes of the encoder");
    expect_encoder(sets[4], "J changes of the encoder");

    for (int k = 1; k < 5; k++)
      dmg_tb_log::check(firsts[k].complete, $sformatf("first frame of J = %0d not coded", sets[k].J));
    dmg_tb_log::check(codec.hard.frames_compared - compared == sent,
                      $sformatf("%0d looped frames decoded, %0d sent", codec.hard.frames_compared - compared, sent));
    dmg_tb_log::check(env.line.recon_expected == 0, "a looped frame was lost in the plan");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_codec_j_tails: (3,6) frames at L = 16 and 512 with early and late TLAST
// -----------------------------------------------------------------------------
class dmg_t_codec_j_tails extends dmg_tb_codec_test;
  function new(dmg_tb_env env);
    super.new("t_codec_j_tails", env);
  endfunction

  // Due, early (inside and one beat before the due beat), missing with
  // excess beats, and a late beat on the last information position
  task play(dmg_tb_set set, bit every_case);
    dmg_tb_info_frame one;
    int               last_position = set.L - set.tails() - 1;
    codec.driver.send(info_frame(set, INFO_WALKING, pick(0, M - 1), 10));
    one = info_frame(set);
    one.early_position = pick(1, last_position - 1);
    one.early_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);
    one = info_frame(set);
    one.extra_beats = pick(1, 8);
    codec.driver.send(one);
    if (!every_case) return;
    one = info_frame(set);
    one.early_position = last_position;
    one.early_beat     = one.beats() - 2;
    codec.driver.send(one);
    one = info_frame(set);
    one.late_position = last_position;
    one.late_beat     = pick(0, one.beats() - 1);
    codec.driver.send(one);
    codec.driver.send(info_frame(set, INFO_RANDOM, 0, 25));
  endtask

  task body();
    dmg_tb_set short_set = new();
    dmg_tb_set long_set;
    if (!variant_a_build()) return;
    short_set.W = 6;
    short_set.P = 16;
    short_set.L = 16;
    short_set.recommended_j3();
    long_set   = short_set.copy();
    long_set.L = 512;
    env.budget = first_frame(short_set) + longint'(6 + ENC_SLOTS + 1) * 16 * 16 +
                 longint'(3 + ENC_SLOTS + 1) * 512 * 16 + 20_000;
    start_codec();
    codec.coded.loop = 1;
    apply_encoder(short_set, 1);
    play(short_set, 1);
    wait_loop("(3,6) information TLAST at L = 16");
    expect_encoder(short_set, "L = 16");

    apply_encoder(long_set, 1);
    play(long_set, 0);
    wait_loop("(3,6) information TLAST at L = 512");
    expect_encoder(long_set, "L = 512");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_j_test(string name, dmg_tb_env env);
  dmg_t_j_change       change;
  dmg_t_j_back_to_back back_to_back;
  dmg_t_j_tails        tails;
  dmg_t_j_first_blocks first_blocks;
  dmg_t_j_shifts       shifts;
  dmg_t_j_llr          llr;
  dmg_t_j_reset        reset;
  dmg_t_j_regs         regs;
  dmg_t_codec_j_change codec_change;
  dmg_t_codec_j_tails  codec_tails;
  case (name)
    "t_j_change":       begin change       = new(env); return change;       end
    "t_j_back_to_back": begin back_to_back = new(env); return back_to_back; end
    "t_j_tails":        begin tails        = new(env); return tails;        end
    "t_j_first_blocks": begin first_blocks = new(env); return first_blocks; end
    "t_j_shifts":       begin shifts       = new(env); return shifts;       end
    "t_j_llr":          begin llr          = new(env); return llr;          end
    "t_j_reset":        begin reset        = new(env); return reset;        end
    "t_j_regs":         begin regs         = new(env); return regs;         end
    "t_codec_j_change": begin codec_change = new(env); return codec_change; end
    "t_codec_j_tails":  begin codec_tails  = new(env); return codec_tails;  end
    default:            return make_z_test(name, env);
  endcase
endfunction
