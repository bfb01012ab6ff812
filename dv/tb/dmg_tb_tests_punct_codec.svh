// =============================================================================
// dmg_tb_tests_punct_codec.svh : variant A tests of puncturing
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_tb_punct_codec_test extends dmg_tb_codec_test;
  function new(string name, dmg_tb_env env);
    super.new(name, env);
  endfunction

  // base at q quarters and protograph J with masks of the given kind: 0 none,
  // 1 random, 2 to 5 family members 1 to 4. W, I and P are those of base.
  // Masks that do not fit P give way to family member 4, which fits P >= 3Q.
  function dmg_tb_set variant(dmg_tb_set base, int q, int J, int kind);
    dmg_tb_set set = base.copy();
    set.J = J;
    set.T = pick(1, T_MAX);
    set.set_family(0);
    set.set_z(q * QUARTER);
    set.fill(TABLE_RANDOM);
    if (kind == 1) begin
      int tries = 0;
      do begin
        set.set_masks(pick(0, 255), pick(0, 255), pick(0, 255), pick(0, 255));
        tries++;
      end while (set.code() != STATUS_OK && tries < 100);
    end else if (kind >= 2) begin
      set.set_family(kind - 1);
    end
    if (set.code() != STATUS_OK) set.set_family(4);
    dmg_tb_log::check(set.code() == STATUS_OK,
                      $sformatf("plan: %s is refused with %0d", set.describe(), set.code()));
    return set;
  endfunction

  // W and I that fit P, W drawn and I the largest that fits
  function void fit_window(dmg_tb_set set);
    do begin
      set.W = pick(4, dmg_tb_set::w_most);
      set.I = set.most_iterations();
    end while (set.I == 0);
  endfunction

  // Frames of a set with neither pauses nor a lead, so that they run back to back
  function void send_tight(dmg_tb_set set, int count);
    for (int n = 0; n < count; n++) begin
      dmg_tb_info_frame one = info_frame(set, n % 2 == 0 ? INFO_RANDOM : INFO_WALKING, pick(0, M - 1), 0);
      one.lead_most = 0;
      codec.driver.send(one);
    end
  endfunction

  // APPLY_ENC of a set refused with the given code, the applied sets of
  // both sides and DEC_CODE kept
  task refuse_encoder(dmg_tb_set bad, int code, dmg_tb_set kept, string what);
    bit [31:0] data;
    dmg_tb_log::check(bad.code() == code,
                      $sformatf("plan: %s: %s refuses with %0d, not %0d", what, bad.describe(), bad.code(), code));
    env.configure(bad, 0);
    env.write(REG_COMMAND, 32'h2);
    env.read(REG_STATUS, data);
    dmg_tb_log::check(data[STATUS_ENC_CODE +: 4] == 4'(code) && !data[STATUS_ENC_PENDING] && data[3:0] == 4'(STATUS_OK),
                      $sformatf("%s: STATUS 0x%08h, ENC_CODE %0d and DEC_CODE 0 expected, nothing pending",
                                what, data, code));
    env.expect_reg(REG_IRQ_STATUS, 1 << EVENT_REFUSED, 1 << EVENT_REFUSED, {what, ": REFUSED"});
    env.write(REG_IRQ_STATUS, 1 << EVENT_REFUSED);
    expect_encoder(kept, what);
    env.expect_reg(REG_DEC_ACTIVE, kept.active_word(), '1, {what, ": DEC_ACTIVE"});
    env.expect_reg(REG_DEC_ACTIVE_PM, kept.masks_word(), '1, {what, ": DEC_ACTIVE_PM"});
  endtask

  // Coded frames from done[first] on that follow the frame before them in
  // the next slot
  function int back_to_back(int first);
    int joined = 0;
    for (int k = first + 1; k < codec.coded.done.size(); k++) begin
      dmg_tb_info_frame earlier = codec.coded.done[k - 1];
      dmg_tb_info_frame later   = codec.coded.done[k];
      if (later.set.same_grid(earlier.set) && later.sof == earlier.sof + longint'(earlier.set.L) * earlier.set.P)
        joined++;
    end
    return joined;
  endfunction
endclass

// -----------------------------------------------------------------------------
// t_pm_codec_p3q: back-to-back frames at P = 3Q
// -----------------------------------------------------------------------------
// P = 3Q at Q = 3 or 4, masks that send at most Q parity beats in every
// phase, frames back to back through the encoder and the decoder. A tail's
// hard decisions end on the last cycle of its slot (Deming-LDPC Design
// Review, row L6), and every coded and hard-decision beat, TLAST included,
// is compared with the model.
class dmg_t_pm_codec_p3q extends dmg_tb_punct_codec_test;
  function new(dmg_tb_env env);
    super.new("t_pm_codec_p3q", env);
  endfunction

  task body();
    dmg_tb_set base  = new();
    dmg_tb_set set;
    dmg_tb_set bad;
    int        count = plusarg("FRAMES", 4);
    int        q     = plusarg("Q", pick(3, 4));
    int        first;
    longint    compared;
    if (!variant_a_build()) return;
    start_codec();
    env.capability();

    base.P = 3 * q;
    base.L = pick(16, 32);
    fit_window(base);
    set = variant(base, q, pick(3, 4), pick(0, 1) == 0 ? 5 : 1);
    if (set.P != 3 * q || set.n_max() > q)
      dmg_tb_log::fail($sformatf("plan: %s is not at P = 3Q with n_max <= Q", set.describe()));
    dmg_tb_log::note($sformatf("set %s", set.describe()));

    env.budget = first_frame(set) + longint'(count + set.W + 4) * set.L * set.P + 8000;
    codec.coded.loop = 1;
    apply_encoder(set, 1);
    compared = codec.hard.frames_compared;
    first    = codec.coded.done.size();
    send_tight(set, count);
    wait_loop("frames at P = 3Q");
    expect_encoder(set, "frames at P = 3Q");
    dmg_tb_log::check(back_to_back(first) == count - 1,
                      $sformatf("%0d of %0d coded frames at P = 3Q followed the frame before in the next slot",
                                back_to_back(first), count - 1));
    dmg_tb_log::check(codec.hard.frames_compared - compared == count,
                      $sformatf("%0d looped frames compared bit by bit, %0d sent",
                                codec.hard.frames_compared - compared, count));

    // Encoder refusals at the smallest window, so that no earlier rule fails
    bad = set.copy();
    bad.W = 4;
    bad.I = 1;
    bad.P = 3 * q - 1;
    refuse_encoder(bad, STATUS_FIT_BEATS, set, "APPLY_ENC at P = 3Q - 1");
    bad.P = 3 * q;
    bad.PM[pick(0, PHASES - 1)] |= (1 << (2 * q)) - 1;
    bad.member = -1;
    refuse_encoder(bad, STATUS_PUNCT_ALL, set, "APPLY_ENC with a phase punctured whole");
  endtask
endclass

// -----------------------------------------------------------------------------
// t_pm_codec_change: masks, Z and J changed in mid-frame
// -----------------------------------------------------------------------------
// One W and P from 12 to 16, six sets at Q = 4, 4, 2, 3, 1, 4 with J flipped
// at each and masks that come and go. Each APPLY of both sides is written
// in the middle of a frame's information with SYNC_SET on: the frame then
// coming in keeps the old masks, ENC_ACTIVE_PM still reads them, and the
// next frame takes the new set at the encoder and at the decoder.
class dmg_t_pm_codec_change extends dmg_tb_punct_codec_test;
  function new(dmg_tb_env env);
    super.new("t_pm_codec_change", env);
  endfunction

  task body();
    int               quarters[6] = '{4, 4, 2, 3, 1, 4};
    int               kinds[6]    = '{5, 1, 0, 3, 1, 0};
    int               per_set     = plusarg("FRAMES", 2);
    dmg_tb_set        base        = new();
    dmg_tb_set        sets[$];
    dmg_tb_info_frame marked;
    longint           compared;
    int               first;
    if (!variant_a_build()) return;
    start_codec();
    env.capability();

    base.P = pick(12, 16);
    base.L = pick(16, 28);
    fit_window(base);
    foreach (quarters[k]) begin
      sets.push_back(variant(base, quarters[k], k % 2 == 0 ? 4 : 3, kinds[k]));
      dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
    end
    env.budget = first_frame(base) + 20_000;
    foreach (sets[k]) env.budget += longint'(per_set + ENC_SLOTS + 2) * sets[k].L * sets[k].P;

    env.write(REG_CTRL, 32'h7);
    codec.coded.loop = 1;
    compared = codec.hard.frames_compared;
    first    = codec.coded.done.size();
    foreach (sets[k]) begin
      if (k == 0) begin
        apply_encoder(sets[k], 1);
      end else begin
        // The decoder holds one pending set, so the one before must be taken first
        while (marked.sof < 0 || now() < marked.sof + 4) env.cycles(1);
        apply_encoder(sets[k], 1, 0);
        env.expect_reg(REG_ENC_ACTIVE_PM, sets[k - 1].masks_word(), '1,
                       "ENC_ACTIVE_PM after an APPLY in the middle of a frame");
      end
      send_tight(sets[k], per_set);
      marked = codec.driver.queue[codec.driver.queue.size() - per_set];
    end
    wait_loop("masks, Z and J changed");
    expect_encoder(sets[sets.size() - 1], "masks, Z and J changed");
    dmg_tb_log::check(back_to_back(first) == per_set * sets.size() - 1,
                      $sformatf("%0d of %0d coded frames followed the frame before in the next slot",
                                back_to_back(first), per_set * sets.size() - 1));
    dmg_tb_log::check(codec.hard.frames_compared - compared == per_set * sets.size(),
                      $sformatf("%0d looped frames compared bit by bit, %0d sent",
                                codec.hard.frames_compared - compared, per_set * sets.size()));
    dmg_tb_log::check(env.line.recon_expected == 0, "a looped frame was lost to a W or P change");
  endtask
endclass

function automatic dmg_tb_test make_punct_codec_test(string name, dmg_tb_env env);
  dmg_t_pm_codec_p3q    p3q;
  dmg_t_pm_codec_change change;
  case (name)
    "t_pm_codec_p3q":    begin p3q    = new(env); return p3q;    end
    "t_pm_codec_change": begin change = new(env); return change; end
    default:             return null;
  endcase
endfunction
