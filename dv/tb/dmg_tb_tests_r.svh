// =============================================================================
// dmg_tb_tests_r.svh : directed tests of pair issue and wide windows
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_r_test extends dmg_tb_z_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // Reset, then CAPABILITY sizes the sets of the test
  task start();
    if (codec != null) codec.driver.background = 0;
    env.reset();
    env.capability();
  endtask

  // Fails at once on a build of one row processor
  function bit pair_build();
    if (dmg_tb_set::rows != 2)
      dmg_tb_log::fail($sformatf("%s needs a build of two row processors, CAPABILITY gives R = %0d", name,
                                 dmg_tb_set::rows));
    return dmg_tb_set::rows == 2;
  endfunction

  // The same set again on a fresh table of the same kind
  function dmg_tb_set redrawn(dmg_tb_set from);
    dmg_tb_set set = from.copy();
    set.fill(from.kind);
    return set;
  endfunction

  // Variant A: frames of the given sets through the encoder, each set taken
  // by APPLY_ENC alone at a frame boundary. The coded monitor checks every
  // frame's information and dumps it for the H check, and ENC_ACTIVE must
  // show the last set. The coded output is not looped into the decoder.
  task encode(dmg_tb_set sets[$], int frames, string what);
    longint checked;
    if (codec == null) return;
    foreach (sets[k]) env.budget += first_frame(sets[k]) + longint'(frames + ENC_SLOTS + 1) * sets[k].L * sets[k].P;
    codec.coded.loop = 0;
    checked = codec.coded.frames_checked;
    env.write(REG_CTRL, 32'h3);
    foreach (sets[k]) begin
      apply_encoder(sets[k], 0);
      for (int n = 0; n < frames; n++)
        codec.driver.send(info_frame(sets[k], n == 0 ? INFO_WALKING : INFO_RANDOM, pick(0, M - 1)));
    end
    wait_coded();
    check_encoder(what);
    expect_encoder(sets[sets.size() - 1], what);
    dmg_tb_log::check(codec.coded.frames_checked - checked == longint'(sets.size()) * frames,
                      $sformatf("%s: %0d coded frames checked, %0d sent", what,
                                codec.coded.frames_checked - checked, sets.size() * frames));
  endtask

  // Most frames seen with positions between arrival and output at once
  int most_in_flight;

  task watch_flight();
    forever begin
      int frames[int];
      frames.delete();
      env.cycles(1);
      foreach (env.latency.due[n]) frames[env.latency.due[n].frame] = 1;
      if (env.latency.running != null) frames[env.latency.running.frame] = 1;
      if (frames.num() > most_in_flight) most_in_flight = frames.num();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_pairs: pairs at W = 4 and W = 5, frames back to back
// -----------------------------------------------------------------------------
// At W = 4 a row block is first read at cycle A + 1 of the slot after its
// position arrived, the earliest read after the commit at cycle C - 1.
class dmg_t_r_pairs extends dmg_tb_r_test;
  function new(dmg_tb_env env);
    super.new("t_r_pairs", env);
  endfunction

  task body();
    dmg_tb_set sets[$];
    env.budget = 200_000;
    start();
    if (!pair_build()) return;

    // W = 4: the tightest slot of P = 8, then three passes at P = 16
    sets.push_back(sized(2, 4, 1, 8, 24));
    sets.push_back(sized(4, 4, 3, 16, 20));
    // W = 5: processor 1 idle in the last step of every pass
    sets.push_back(sized(2, 5, 1, 8, 24));
    sets.push_back(sized(4, 5, 3, 16, 20));
    foreach (sets[k]) begin
      dmg_tb_set chained[$];
      chained.push_back(sets[k]);
      for (int n = 1; n < 3; n++) chained.push_back(n == 1 ? sets[k] : redrawn(sets[k]));
      chain(chained, $sformatf("W = %0d, P = %0d, I = %0d", sets[k].W, sets[k].P, sets[k].I));
    end

    // The tightest slots through the encoder on variant A
    encode('{sets[0], sets[2]}, 2, "encoder at W = 4 and W = 5, P = 8");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_odd_w: odd W at the largest I that fits
// -----------------------------------------------------------------------------
class dmg_t_r_odd_w extends dmg_tb_r_test;
  function new(dmg_tb_env env);
    super.new("t_r_odd_w", env);
  endfunction

  // The largest fitting I, and one more refused with FIT_SLOT or FIT_WB
  task run_odd(int w, int p, int q);
    dmg_tb_set set  = sized(q, w, 1, p, pick(16, 28));
    dmg_tb_set over;
    set.I = set.most_iterations();
    if (set.code() != STATUS_OK || set.W % 2 == 0) begin
      dmg_tb_log::fail($sformatf("test plan set %s is not an odd W that fits", set.describe()));
      return;
    end
    if (set.I < I_MAX) begin
      over = set.copy();
      over.I++;
      expect_refusal(over, over.code() == STATUS_FIT_SLOT ? STATUS_FIT_SLOT : STATUS_FIT_WB,
                     $sformatf("I = %0d at W = %0d, P = %0d", over.I, w, p));
    end
    run_set(set, 2);
  endtask

  task body();
    int w_most;
    env.budget = 300_000;
    start();
    w_most = dmg_tb_set::w_most;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // The widest odd window, slot rule tight at P = 40
    run_odd(w_most - 1, 40, pick(1, 4));
    // W = 5 at I = 8, write-back rule tight at P = 41
    run_odd(5, 41, pick(1, 4));
    // Drawn odd W and P
    for (int k = 0; k < 2; k++) begin
      int w = 5 + 2 * pick(0, (w_most - 6) / 2);
      int p = pick(16, 64);
      run_odd(w, p, pick(1, 4));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_rails: posteriors that both row blocks of a pair push past a rail
// -----------------------------------------------------------------------------
// Saturated channel values of one sign drive every posterior of a frame to
// that rail, so the shared bits of every pair saturate after the first of
// its two deltas. A saturated codeword with a few signs flipped adds deltas
// of both signs at the rails. The model gives every expected value, and the
// soft output must show both rails.
class dmg_t_r_rails extends dmg_tb_r_test;
  int plus_rail;
  int minus_rail;

  function new(dmg_tb_env env);
    super.new("t_r_rails", env);
  endfunction

  task watch_rails();
    forever begin
      @(negedge env.ctl.clk);
      if (env.out_if.tvalid === 1'b1 && env.ctl.rst_n === 1'b1) begin
        for (int lane = 0; lane < OUT_WIDTH / 8; lane++) begin
          byte value = byte'(env.out_if.tdata[8 * lane +: 8]);
          if (value == 127) plus_rail++;
          if (value == -127) minus_rail++;
        end
      end
    end
  endtask

  // kind 0 all +31, 1 all -31, 2 a saturated codeword with flipped signs
  function dmg_tb_frame rail_frame(dmg_tb_set set, int kind);
    dmg_tb_frame one = frame(set, DATA_SATURATED);
    env.stimulus.fill(one);
    foreach (one.llr[k]) begin
      if (kind == 0) one.llr[k] = 8'sd31;
      else if (kind == 1) one.llr[k] = -8'sd31;
      else if (pick(0, 31) == 0) one.llr[k] = one.llr[k] < 0 ? 8'sd31 : -8'sd31;
    end
    return one;
  endfunction

  task body();
    dmg_tb_set sets[$];
    if (VARIANT_A) begin
      dmg_tb_log::fail("t_r_rails reads posteriors and needs the variant B build");
      return;
    end
    env.budget = 200_000;
    start();
    if (!pair_build()) return;
    fork
      watch_rails();
    join_none

    // J = 4, so a pair's row blocks share up to three positions
    sets.push_back(sized(4, 8, 4, 32, 20));
    sets.push_back(sized(4, dmg_tb_set::w_most, 2, 24, 20));
    sets.push_back(sized(4, 7, 3, 24, 20));
    foreach (sets[k]) begin
      sets[k].J = DL;
      sets[k].fill(TABLE_RANDOM);
      env.configure(sets[k]);
      for (int kind = 0; kind < 3; kind++) begin
        dmg_tb_frame one = rail_frame(sets[k], kind);
        one.after_idle = kind == 0;
        env.line.send(one);
      end
      env.took(sets[k]);
      env.wait_quiet();
      env.check_counters($sformatf("rails, %s", sets[k].describe()));
      dmg_tb_log::note($sformatf("rails: %0d output lanes at +127, %0d at -127 so far", plus_rail, minus_rail));
    end
    dmg_tb_log::check(plus_rail > 0 && minus_rail > 0,
                      $sformatf("soft output reached +127 in %0d and -127 in %0d lanes, both rails expected",
                                plus_rail, minus_rail));
    $display("rails: %0d output lanes at +127, %0d at -127", plus_rail, minus_rail);
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_contexts: three frames of L = 16 in flight at W = 16
// -----------------------------------------------------------------------------
// Each frame changes the table, I, Z or J, none of which waits for idle, so
// the frames run back to back and three of them share the window.
class dmg_t_r_contexts extends dmg_tb_r_test;
  function new(dmg_tb_env env);
    super.new("t_r_contexts", env);
  endfunction

  task body();
    dmg_tb_set sets[$];
    dmg_tb_set next;
    env.budget = 100_000;
    start();
    if (!pair_build()) return;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);
    fork
      watch_flight();
    join_none

    sets.push_back(sized(4, 16, 2, 16, 16));
    for (int k = 1; k < 9; k++) begin
      next = sets[k - 1].copy();
      case (k % 4)
        1: next.fill(TABLE_RANDOM);
        2: next.I = 3 - next.I;
        3: begin
          next.Z = pick(1, 3) * QUARTER;
          if (next.Z == sets[k - 1].Z) next.Z = M;
          next.Q = next.Z / QUARTER;
          next.fill(TABLE_RANDOM);
        end
        default: begin
          next.J = next.J == DL ? J_LEAST : DL;
          next.fill(TABLE_RANDOM);
        end
      endcase
      sets.push_back(next);
    end
    chain(sets, "W = 16, L = 16, a set change at every frame");
    dmg_tb_log::check(most_in_flight >= 3,
                      $sformatf("at most %0d frames in flight, three expected", most_in_flight));
    $display("contexts: at most %0d frames in flight", most_in_flight);

    // W = 16 through the encoder on variant A, at two of the changed sets
    encode('{sets[0], sets[3]}, 2, "encoder at W = 16");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_reset: reset in mid-traffic at W = 16
// -----------------------------------------------------------------------------
class dmg_t_r_reset extends dmg_tb_r_test;
  function new(dmg_tb_env env);
    super.new("t_r_reset", env);
  endfunction

  task body();
    dmg_tb_set   shipped = new();
    dmg_tb_set   wide;
    dmg_tb_frame one;
    dmg_tb_frame two;
    longint      cut;
    int          hold;
    env.budget = 200_000;
    start();
    if (!pair_build()) return;
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);
    wide = sized(4, dmg_tb_set::w_most, 2, 16, 24);

    // Mid-frame, with an access phase in the first cycle after reset whose
    // setup phase fell in reset
    env.configure(wide);
    env.send(frame(wide, DATA_CODEWORD, 0, 1));
    one = frame(wide, DATA_CODEWORD);
    env.send(one);
    env.send(frame(wide, DATA_CODEWORD));
    env.took(wide);
    env.wait_started(one);
    env.wait_cycle(one.sof_cycle + pick(1, wide.L * wide.P - 1));
    hold = pick(1, 5);
    cut  = now();
    fork
      env.reset(hold, 0);
      env.expect_reg(REG_CAPABILITY, 32'h0, '1, "access phase in the first cycle after reset, set up in reset",
                     cut + hold);
    join
    dmg_tb_log::check(env.apb.last_access == cut + hold,
                      $sformatf("access phase at cycle %0d, reset released at %0d", env.apb.last_access,
                                cut + hold));
    env.expect_reg(REG_DEC_ACTIVE, shipped.active_word(), ACTIVE_MASK, "set after reset");
    env.expect_reg(REG_CFG_W, 8, '1, "CFG_W after reset");

    // W = 16 restored, traffic again
    env.configure(wide);
    env.send(frame(wide, DATA_CODEWORD, 0, 1));
    env.send(frame(wide, DATA_CODEWORD));
    env.took(wide);
    env.wait_quiet();
    env.check_counters("W = 16 after a reset in mid-frame");

    // Mid-frame again, then a start of frame and an APB setup phase in the
    // first cycle after reset
    env.send(frame(wide, DATA_CODEWORD, 0, 1));
    env.cycles(pick(20, wide.L * wide.P - 20));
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
      env.write(REG_CFG_W, 32'(dmg_tb_set::w_most), 4'hF, cut + hold + 1);
    join
    env.took(shipped);
    env.wait_quiet();
    dmg_tb_log::check(two.fate == FATE_ACCEPTED && two.sof_cycle == cut + hold,
                      $sformatf("start of frame at cycle %0d %s, reset released at %0d", two.sof_cycle,
                                two.fate.name(), cut + hold));
    env.expect_reg(REG_CFG_W, 32'(dmg_tb_set::w_most), '1, "CFG_W set up in the first cycle after reset");
    env.check_counters("start of frame in the first cycle after reset");

    // And W = 16 once more, and through the encoder on variant A
    run_set(wide, 2);
    encode('{wide}, 2, "encoder at W = 16 after the resets");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_r_regs: CAPABILITY, VERSION, CFG_W bit 4 and W[4] in DEC_ACTIVE
// -----------------------------------------------------------------------------
// Runs at both R. The build's own R is what CAPABILITY must report.
class dmg_t_r_regs extends dmg_tb_r_test;
  function new(dmg_tb_env env);
    super.new("t_r_regs", env);
  endfunction

  // APPLY_DEC of a set at window w, refused above W_MAX, and the applied
  // window as DEC_ACTIVE shows it once a frame took the set
  task window(int w);
    dmg_tb_set set  = sized(4, w > BUILD_R * WIDE_W ? 4 : w, 1, 24, 16);
    bit [31:0] data;
    set.W = w;
    if (w > BUILD_R * WIDE_W) begin
      expect_refusal(set, STATUS_W_RANGE, $sformatf("W = %0d", w));
      env.expect_reg(REG_DEC_ACTIVE, env.applied.active_word(), '1, $sformatf("DEC_ACTIVE after W = %0d", w));
      return;
    end
    dmg_tb_log::check(set.code() == STATUS_OK, $sformatf("plan: %s does not fit", set.describe()));
    env.configure(set);
    env.expect_reg(REG_CFG_W, 32'(w), '1, "CFG_W");
    env.send(frame(set, DATA_CODEWORD, 0, !set.same_grid(env.applied)));
    env.took(set);
    env.wait_quiet();
    env.read(REG_DEC_ACTIVE, data);
    dmg_tb_log::check(data[3:0] == 4'(w) && data[ACTIVE_W_HIGH] == (w >= 16),
                      $sformatf("DEC_ACTIVE 0x%08h at W = %0d: W[3:0] %0d, W[4] %0b", data, w, data[3:0],
                                data[ACTIVE_W_HIGH]));
    env.expect_reg(REG_DEC_ACTIVE, set.active_word(), '1, "DEC_ACTIVE");
  endtask

  task body();
    bit [31:0] capability = (32'(M) << 16) | (32'(8 * BUILD_R) << 8) | 32'(BUILD_R);
    bit [31:0] param      = 32'(M) | (32'(D) << 16) | (32'((8 * BUILD_R) % 16) << 20) | (32'(VARIANT_A) << 24);
    env.budget = 100_000;
    start();
    if (VARIANT_A) env.write(REG_CTRL, 32'h1);

    // Build registers, read only
    env.expect_reg(REG_CAPABILITY, capability, '1, "CAPABILITY");
    env.expect_reg(REG_CAPABILITY | 12'h1, capability, '1, "CAPABILITY at a byte address");
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION");
    env.expect_reg(REG_PARAM, param, '1, "PARAM");
    env.write(REG_CAPABILITY, '0, 4'hF, -1, 1);
    env.write(REG_VERSION, '0, 4'hF, -1, 1);
    env.expect_reg(REG_CAPABILITY, capability, '1, "CAPABILITY after a write");
    env.expect_reg(REG_VERSION, VERSION_EXPECTED, '1, "VERSION after a write");

    // CFG_W is five bits in every build
    env.expect_reg(REG_CFG_W, 8, '1, "CFG_W after reset");
    env.write(REG_CFG_W, '1);
    env.expect_reg(REG_CFG_W, 32'h1F, '1, "CFG_W after writing ones");
    env.write(REG_CFG_W, 32'h30);
    env.expect_reg(REG_CFG_W, 32'h10, '1, "CFG_W after writing 0x30");
    env.write(REG_CFG_W, 32'h0000_1F00, 4'b1110);
    env.expect_reg(REG_CFG_W, 32'h10, '1, "CFG_W after a write above its byte");
    env.expect_reg(REG_DEC_ACTIVE, 32'h0010_4328, '1, "DEC_ACTIVE after reset");

    // W[4] of the applied set, and W above W_MAX refused
    window(16);
    window(9);
    window(15);
    window(17);
    window(31);
    window(8);
    window(16);
    env.check_counters("windows");

    // ENC_ACTIVE shows W[4] of a set that a coded frame took, on variant A
    if (BUILD_R * WIDE_W >= 16) encode('{sized(4, 16, 1, 24, 16)}, 1, "encoder at W = 16");
    else encode('{sized(4, BUILD_R * WIDE_W, 1, 24, 16)}, 1, "encoder at W_MAX");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_r_test(string name, dmg_tb_env env);
  dmg_t_r_pairs    pairs;
  dmg_t_r_odd_w    odd_w;
  dmg_t_r_rails    rails;
  dmg_t_r_contexts contexts;
  dmg_t_r_reset    reset;
  dmg_t_r_regs     regs;
  case (name)
    "t_r_pairs":    begin pairs    = new(env); return pairs;    end
    "t_r_odd_w":    begin odd_w    = new(env); return odd_w;    end
    "t_r_rails":    begin rails    = new(env); return rails;    end
    "t_r_contexts": begin contexts = new(env); return contexts; end
    "t_r_reset":    begin reset    = new(env); return reset;    end
    "t_r_regs":     begin regs     = new(env); return regs;     end
    default:        return make_es_test(name, env);
  endcase
endfunction
