// =============================================================================
// dmg_lb_far_check.svh : far decoder output against the information coded
// =============================================================================

// Hard decisions are compared with the information as the encoder coded it,
// late beats as zero. A frame whose channel values so far have no wrong sign
// is compared beat by beat, since a position's decision depends on no
// position after the window, and those have reached the line by the time it
// is emitted. A whole frame sent through a noise case is compared once its
// last beat is out, and only when no position carried UNSAT.
class dmg_lb_far_check;
  typedef struct {
    dmg_lb_frame frame;
    int          t;
    int          beat;
  } due_t;

  bit                              variant_a;
  virtual dmg_out_if #(SOFT_WIDTH) soft_out;
  virtual dmg_out_if #(HARD_LANES) hard_out;
  virtual dmg_ctl_if               ctl;
  dmg_model                        model;

  due_t                           due[longint];
  dmg_lb_frame                    by_far_sof[longint];
  int                             accepted_seen;
  bit                             in_reset;

  longint                         beats;
  longint                         bits;
  longint                         positions;
  int                             frames_lost;
  int                             positions_reset;
  int                             frames_taken;

  // Whole frames at the far output
  int                             frames_whole;
  int                             frames_compared;
  int                             noise_compared;
  int                             frames_unsat;
  int                             syndromes_checked;
  int                             syndromes_skipped;

  function new(bit variant_a, virtual dmg_out_if #(SOFT_WIDTH) soft_out, virtual dmg_out_if #(HARD_LANES) hard_out,
               virtual dmg_ctl_if ctl, dmg_model model);
    this.variant_a = variant_a;
    this.soft_out      = soft_out;
    this.hard_out      = hard_out;
    this.ctl       = ctl;
    this.model     = model;
  endfunction

  // Beats of position t at the far output: Q hard-decision beats, or the
  // 2Q information beats and the n_s sent parity beats, a tail position its
  // sent parity beats alone
  function int beats_of(dmg_lb_frame frame, int t);
    if (variant_a) return frame.Q();
    return (frame.tail(t) ? 0 : 2 * frame.Q()) + frame.set.n_sent(t);
  endfunction

  // Quarters of the frame whose output beat is due in cycle, 0 without one
  function int quarters_at(longint cycle);
    if (!due.exists(cycle)) return 0;
    return due[cycle].frame.Q();
  endfunction

  // Beats of the position whose output beat is due in cycle, 0 without one
  function int beats_at(longint cycle);
    if (!due.exists(cycle)) return 0;
    return beats_of(due[cycle].frame, due[cycle].t);
  endfunction

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------
  function void expect_frame(dmg_lb_frame frame);
    int W = frame.decoding().W;
    int P = frame.decoding().P;
    int L = frame.L();
    by_far_sof[frame.far_sof] = frame;
    for (int t = 0; t < L; t++) begin
      bit     tail  = frame.tail(t);
      longint first = frame.far_sof + longint'(t + W + 2) * P + (tail ? 2 * frame.Q() : 0);
      int     count = beats_of(frame, t);
      for (int b = 0; b < count; b++) begin
        due_t entry;
        entry.frame = frame;
        entry.t     = t;
        entry.beat  = b;
        if (due.exists(first + b))
          dmg_tb_log::fail($sformatf("%s and %s are due at the far output in the same cycle %0d",
                                     frame.describe(), due[first + b].frame.describe(), first + b));
        due[first + b] = entry;
      end
    end
  endfunction

  function void truncate(dmg_lb_frame frame);
    frame.truncated = 1;
  endfunction

  // Positions of frames that reached the far decoder before or during its
  // reset are lost without output
  function void far_reset(longint cycle);
    longint keys[$];
    foreach (due[c]) if (due[c].frame.far_sof <= cycle) keys.push_back(c);
    foreach (keys[k]) begin
      if (due[keys[k]].beat == 0) positions_reset++;
      due.delete(keys[k]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(negedge ctl.clk);
      step(now());
      @(posedge ctl.clk);
      check_take(now() - 1);
    end
  endtask

  function void step(longint cycle);
    bit   valid = (variant_a ? hard_out.tvalid : soft_out.tvalid) === 1'b1;
    due_t entry;

    if (ctl.rst_n !== 1'b1) begin
      in_reset = 1;
      far_reset(cycle);
      return;
    end
    in_reset = 0;

    if (!due.exists(cycle)) begin
      if (valid) dmg_tb_log::fail($sformatf("far output beat in cycle %0d that no coded frame explains", cycle));
      return;
    end
    entry = due[cycle];
    due.delete(cycle);
    if (!valid) begin
      if (!entry.frame.far_lost) begin
        frames_lost++;
        dmg_tb_log::fail($sformatf("%s lost: position %0d beat %0d was due at the far output in cycle %0d",
                                   entry.frame.describe(), entry.t, entry.beat, cycle));
      end
      entry.frame.far_lost = 1;
      return;
    end
    if (variant_a) compare(entry, SOFT_WIDTH'(hard_out.tdata), hard_out.tuser, hard_out.tlast === 1'b1);
    else compare(entry, soft_out.tdata, soft_out.tuser, soft_out.tlast === 1'b1);
  endfunction

  function void compare(due_t entry, logic [SOFT_WIDTH-1:0] data, logic [3:0] user, bit last);
    dmg_lb_frame frame    = entry.frame;
    int          L        = frame.L();
    bit          tail     = frame.tail(entry.t);
    int          count    = beats_of(frame, entry.t);
    column_t     coded;
    bit          whole    = !frame.truncated;
    bit          exact    = whole && frame.clean;
    int          wrong    = 0;
    int          first    = -1;
    string       what     = $sformatf("%s position %0d beat %0d", frame.describe(), entry.t, entry.beat);

    beats++;
    if (entry.beat == 0) positions++;
    record(entry, data, user[2]);

    // Flags
    dmg_tb_log::check(user[0] == (entry.t == 0 && entry.beat == 0) && user[1] == tail,
                      $sformatf("%s: far TUSER %b, expected SOF %0b TAIL %0b", what, user,
                                entry.t == 0 && entry.beat == 0, tail));
    dmg_tb_log::check(last == (entry.t == L - 1 && entry.beat == count - 1),
                      $sformatf("%s: far TLAST %0b", what, last));
    if (whole) dmg_tb_log::check(user[3] == 1'b0, $sformatf("%s: CADENCE set on a whole frame", what));
    // A punctured bit that the window cannot resolve leaves its checks
    // unsatisfied on a clean line too, so there the model's comparison of
    // TUSER stands for this check.
    if (exact && !frame.set.punctured())
      dmg_tb_log::check(user[2] == 1'b0, $sformatf("%s: UNSAT set on a clean frame", what));

    if (entry.t == L - 1 && entry.beat == count - 1) close_frame(frame);

    // Information bits
    if (!exact || tail) return;
    coded = frame.coded_column(entry.t);
    if (variant_a) begin
      for (int i = 0; i < INFO_LANES; i++) begin
        bit sent = coded[entry.beat * INFO_LANES + i];
        if (data[i] !== sent) begin
          wrong++;
          if (first < 0) first = entry.beat * INFO_LANES + i;
        end
        bits++;
      end
    end else begin
      if (entry.beat >= 2 * frame.Q()) return;
      for (int i = 0; i < LANES; i++) begin
        bit sent = coded[entry.beat * LANES + i];
        bit decision = data[8 * i + 7];
        if (decision !== sent) begin
          wrong++;
          if (first < 0) first = entry.beat * LANES + i;
        end
        bits++;
      end
    end
    if (wrong == 0) begin
      dmg_tb_log::passed++;
      if ((variant_a && entry.beat == frame.Q() - 1) || (!variant_a && entry.beat == 2 * frame.Q() - 1))
        frame.positions_compared++;
    end else begin
      dmg_tb_log::fail($sformatf("%s: %0d hard decisions differ from the information coded, first bit %0d",
                                 what, wrong, first));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decisions of the whole frame
  // ---------------------------------------------------------------------------
  // Variant B sends the information column in beats 0 to 2Q-1 and then the
  // sent parity beats in beat order, a tail position its sent parity beats
  // alone. The information bits of a tail position are pinned to zero. A
  // word holds the Z information bits and then the Z parity bits, and the
  // bits of punctured beats stay 0.
  function void record(due_t entry, logic [SOFT_WIDTH-1:0] data, logic unsat);
    dmg_lb_frame frame = entry.frame;
    bit          tail  = frame.tail(entry.t);
    int          base;

    if (frame.far_word.size() == 0) begin
      frame.far_word  = new[frame.L()];
      frame.far_unsat = new[frame.L()];
      foreach (frame.far_word[t]) frame.far_word[t] = '0;
    end
    frame.far_beats++;
    if (entry.beat == 0) frame.far_unsat[entry.t] = unsat === 1'b1;
    if (variant_a) begin
      if (tail) return;
      for (int i = 0; i < INFO_LANES; i++) frame.far_word[entry.t][entry.beat * INFO_LANES + i] = data[i] === 1'b1;
      return;
    end
    base = tail ? frame.set.Z + frame.set.nth_sent(entry.t, entry.beat) * LANES :
           entry.beat < 2 * frame.Q() ? entry.beat * LANES :
           frame.set.Z + frame.set.nth_sent(entry.t, entry.beat - 2 * frame.Q()) * LANES;
    for (int i = 0; i < LANES; i++) frame.far_word[entry.t][base + i] = data[8 * i + 7] === 1'b1;
  endfunction

  // Called on the last beat of a frame. A frame cut off, lost or shortened by
  // a far reset is left out.
  function void close_frame(dmg_lb_frame frame);
    int L         = frame.L();
    int total     = 0;
    bit any_unsat = 0;
    int wrong     = 0;
    int first     = -1;

    for (int t = 0; t < L; t++) total += beats_of(frame, t);
    if (frame.truncated || frame.far_lost || frame.far_beats != total) return;
    frames_whole++;

    // UNSAT of every position against the syndrome of the decisions seen.
    // Variant A shows no parity decisions, and variant B none of a punctured
    // beat, so there the model's comparison of every output beat, TUSER
    // included, stands for this check.
    if (!variant_a && frame.set.punctured()) syndromes_skipped++;
    if (!variant_a && !frame.set.punctured()) begin
      for (int t = 0; t < L; t++) begin
        bit expected = dmg_lb_code::row_unsatisfied(frame.set, frame.far_word, t) != 0;
        if (frame.far_unsat[t] != expected) begin
          wrong++;
          if (first < 0) first = t;
        end
      end
      if (wrong != 0)
        dmg_tb_log::fail($sformatf({"%s: UNSAT of %0d positions disagrees with the syndrome of the decisions ",
                                    "seen, first position %0d"}, frame.describe(), wrong, first));
      else dmg_tb_log::passed++;
      syndromes_checked++;
    end
    foreach (frame.far_unsat[t]) any_unsat |= frame.far_unsat[t];
    if (any_unsat) begin
      frames_unsat++;
      return;
    end

    // No unsatisfied check, so every information bit must be the one sent
    wrong = 0;
    first = -1;
    for (int t = 0; t < frame.info_positions(); t++) begin
      if (!same_information(frame.far_word[t], frame.coded_column(t), frame.set.Z)) begin
        wrong++;
        if (first < 0) first = t;
      end
    end
    if (wrong != 0) begin
      dmg_tb_log::fail($sformatf({"%s: no position carries UNSAT, yet the decisions of %0d positions differ ",
                                  "from the information sent, first position %0d"}, frame.describe(), wrong, first));
      return;
    end
    dmg_tb_log::passed++;
    frames_compared++;
    if (frame.magnitude <= 0) noise_compared++;
  endfunction

  // Bits 0 to Z-1 of a word against a column
  function bit same_information(position_t word, column_t column, int z);
    for (int b = 0; b < z; b++)
      if (word[b] != column[b]) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Set of every frame the far decoder accepts
  // ---------------------------------------------------------------------------
  // The far model opens a frame with a copy of its applied set in the cycle
  // of the start of frame, and every output beat of the far decoder is
  // compared with that model, so the model's set is the decoder's.
  function void check_take(longint cycle);
    dmg_lb_frame frame;
    if (model.frames_accepted == accepted_seen) return;
    accepted_seen = model.frames_accepted;
    if (!by_far_sof.exists(cycle)) begin
      dmg_tb_log::fail($sformatf("far decoder accepted a start of frame in cycle %0d that no coded frame sent",
                                 cycle));
      return;
    end
    frame = by_far_sof[cycle];
    dmg_tb_log::check(model.applied.equals(frame.decoding()),
                      $sformatf("%s is decoded with %s, not with %s", frame.describe(), model.applied.describe(),
                                frame.decoding().describe()));
    frames_taken++;
  endfunction

  function bit quiet();
    return due.size() == 0;
  endfunction

  function string figures();
    return $sformatf({"far output: %0d positions, %0d beats, %0d information bits compared, ",
                      "%0d frames taken with their own set, %0d lost, %0d positions lost in a far reset"},
                     positions, beats, bits, frames_taken, frames_lost, positions_reset);
  endfunction

  function string frame_figures();
    return $sformatf({"far frames: %0d whole, %0d compared bit for bit with the information sent ",
                      "(%0d of them through the noise case), %0d with UNSAT, %0d with UNSAT checked ",
                      "against the syndrome of their decisions, %0d punctured and not checked so"},
                     frames_whole, frames_compared, noise_compared, frames_unsat, syndromes_checked,
                     syndromes_skipped);
  endfunction
endclass
