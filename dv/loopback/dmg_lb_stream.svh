// =============================================================================
// dmg_lb_stream.svh : coded stream recorded in one build, replayed in another
// =============================================================================

// A stream file holds header lines that start with //, then one line per
// frame start and one per coded beat, in cycle order:
//
//   frame CYCLE NEW_SET W I P L T J Z S0 ... S31
//   beat  CYCLE TUSER TLAST TDATA
//
// CYCLE counts from the first cycle after the transmitter reset, the table
// entries are in register order n = 8e + 2j + c and TDATA is hexadecimal.

// -----------------------------------------------------------------------------
// Recording across a change of P
// -----------------------------------------------------------------------------
// Two sets of another P, FRAMES frames of each on a gap-free link. The coded
// output is written to stream.txt in the +OUT folder, and the far decoder of
// this build decodes it as in lb_wp_change. The first frame of the new set
// must start exactly G + 1 slots after the last position of the old set.
class dmg_lb_record extends dmg_lb_test;
  function new(dmg_lb_env env);
    super.new("lb_record", env);
  endfunction

  task body();
    dmg_cfg      sets[2];
    dmg_lb_frame first_new;
    dmg_lb_frame last_old;
    int          per_set = dmg_tb_test::plusarg("FRAMES", 2);
    int          fd;
    int          gap;
    string       path;

    sets[0] = draw(40, 24);
    do sets[1] = draw(40, 24);
    while (sets[1].P == sets[0].P);
    foreach (sets[k]) begin
      dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
      env.budget += dmg_lb_env::cost(sets[k], per_set + 1, env.delay);
    end

    env.reset_both();
    path = {env.monitor.out_dir, "/stream.txt"};
    fd   = $fopen(path, "w");
    if (fd == 0) begin
      dmg_tb_log::fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "// M = %0d", M);
    $fdisplay(fd, "// R = %0d", dmg_lb_build::R);
    $fdisplay(fd, "// W_MAX = %0d", dmg_lb_build::W_MAX);
    $fdisplay(fd, "// G = %0d", ENCODER_GAP);
    env.monitor.stream_fd = fd;

    // The first frame takes the first set, and the second set waits in both
    // shadow sets for its APPLY
    both(sets[0]);
    fork
      env.shadow(1, sets[1]);
      env.shadow(0, sets[1]);
    join
    env.send(2 * per_set, 0);
    while (env.source.all.size() < per_set || env.source.all[per_set - 1].first_accept < 0) @(env.tx_ctl.drv_cb);
    env.tx_write(REG_COMMAND, 32'h2);
    env.tx_sets.record(sets[1], env.tx_apb.last_access);
    dmg_tb_log::note($sformatf("APPLY_ENC %s in cycle %0d", sets[1].describe(), env.tx_apb.last_access));
    wait_new_set_frame(per_set, first_new, last_old);
    while (last_old.far_sof < 0 || now() <= last_old.far_sof) @(env.tx_ctl.drv_cb);
    env.far_write(REG_COMMAND, 32'h1);
    dmg_tb_log::note($sformatf("APPLY_DEC %s in cycle %0d", sets[1].describe(), env.far_apb.last_access));
    dmg_tb_log::check(first_new.far_sof < 0 || env.far_apb.last_access < first_new.far_sof,
                      "stimulus: APPLY_DEC of the new set ended after its first frame reached the far line");
    env.wait_quiet();
    env.monitor.stream_fd = 0;
    $fclose(fd);

    // G empty slots at the old P, then the new set
    gap = first_new.start_slot - (last_old.start_slot + last_old.L() - 1) - 1;
    dmg_tb_log::check(first_new.started && last_old.started && gap == ENCODER_GAP,
                      $sformatf("%s starts after %0d empty encoder slots, %0d expected", first_new.describe(), gap,
                                ENCODER_GAP));
    dmg_tb_log::note($sformatf("stream of %0d frames written to %s, %0d empty slots before the change of P",
                               env.monitor.coded.size(), path, gap));
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Replay into a decoder of two row processors at W = 16
// -----------------------------------------------------------------------------
// The stream of +STREAM, recorded from a one-processor encoder, is put on the
// far line cycle for cycle from the far reset. Each set of the stream is
// decoded at W = W_MAX = 16 with a fitting I. The far decoder runs with
// SYNC_SET = 1 and, as a receiver would, applies the next set once
// IRQ_STATUS.DEC_TAKE shows that the previous one was taken. Every frame
// must be decoded with the exact latency and no frame dropped.
//
// +CUT_SLOTS=n removes n empty slots of the old P before the first frame of
// the new P, and moves every later frame as much. That frame then arrives
// before the decoder is idle and must be dropped, counted once in
// CNT_RECON_DROP. Its start of frame is marked, so it claims the set, and the
// next frame, unmarked and at idle, must take it and realign the grid.
class dmg_lb_replay extends dmg_lb_test;
  typedef struct {
    longint              cycle;
    bit [LANES-1:0]      data;
    bit [1:0]            user;
    bit                  last;
    int                  frame;
  } beat_t;

  beat_t       beats[$];
  dmg_lb_frame frames[$];
  longint      starts[$];
  int          stream_r = -1;
  int          stream_m = -1;
  int          dropped  = -1;

  function new(dmg_lb_env env);
    super.new("lb_replay", env);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream file
  // ---------------------------------------------------------------------------
  function bit load(string path);
    int    fd = $fopen(path, "r");
    string line;
    string word;
    int    number = 0;

    if (fd == 0) begin
      dmg_tb_log::fail($sformatf("cannot read the stream %s", path));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      int values[$];
      number++;
      if (line.len() > 0 && line[line.len() - 1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0) continue;
      if (line.substr(0, 1) == "//") begin
        void'($sscanf(line, "// M = %d", stream_m));
        void'($sscanf(line, "// R = %d", stream_r));
        continue;
      end
      if ($sscanf(line, "%s", word) != 1) word = "";
      if (word == "beat") begin
        beat_t  beat;
        longint cycle;
        int     user;
        int     last;
        if ($sscanf(line, "beat %d %d %d %h", cycle, user, last, beat.data) != 4) begin
          dmg_tb_log::fail($sformatf("%s line %0d is not a beat: %s", path, number, line));
          $fclose(fd);
          return 0;
        end
        beat.cycle = cycle;
        beat.user  = 2'(user);
        beat.last  = last != 0;
        beats.push_back(beat);
      end else if (word == "frame") begin
        dmg_lb_frame frame;
        split(line.substr(6, line.len() - 1), values);
        if (values.size() != 9 + TABLE_ENTRIES) begin
          dmg_tb_log::fail($sformatf("%s line %0d is not a frame start: %s", path, number, line));
          $fclose(fd);
          return 0;
        end
        frame         = new(frames.size(), pick(2, 31));
        frame.set     = new();
        frame.new_set = values[1] != 0;
        frame.set.W   = values[2];
        frame.set.I   = values[3];
        frame.set.P   = values[4];
        frame.set.L   = values[5];
        frame.set.T   = values[6];
        frame.set.J   = values[7];
        frame.set.Z   = values[8];
        for (int n = 0; n < TABLE_ENTRIES; n++) frame.set.set_entry(n, values[9 + n]);
        frames.push_back(frame);
        starts.push_back(values[0]);
      end else begin
        dmg_tb_log::fail($sformatf("%s line %0d is not understood: %s", path, number, line));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    dmg_tb_log::note($sformatf("stream %s: %0d frames, %0d beats, M = %0d, R = %0d", path, frames.size(),
                               beats.size(), stream_m, stream_r));
    return 1;
  endfunction

  // Decimal numbers separated by spaces
  static function void split(string text, ref int values[$]);
    int value = 0;
    bit in_number = 0;
    for (int k = 0; k <= text.len(); k++) begin
      if (k < text.len() && text[k] >= "0" && text[k] <= "9") begin
        value  = 10 * value + int'(text[k] - "0");
        in_number = 1;
      end else if (in_number) begin
        values.push_back(value);
        value  = 0;
        in_number = 0;
      end
    end
  endfunction

  function void save(string path);
    int fd = $fopen(path, "w");
    int f  = 0;
    if (fd == 0) begin
      dmg_tb_log::fail($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(fd, "// M = %0d", stream_m);
    $fdisplay(fd, "// R = %0d", stream_r);
    foreach (beats[b]) begin
      while (f < frames.size() && starts[f] <= beats[b].cycle) begin
        $fdisplay(fd, "frame %0d %0d %s", starts[f], frames[f].new_set, dmg_lb_monitor::set_fields(frames[f].set));
        f++;
      end
      $fdisplay(fd, "beat %0d %0d %0d %h", beats[b].cycle, beats[b].user, beats[b].last, beats[b].data);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Shortened copy
  // ---------------------------------------------------------------------------
  // Index of the first frame whose set changes W or P, -1 without one
  function int first_change();
    for (int f = 1; f < frames.size(); f++)
      if (!frames[f].set.same_grid(frames[f - 1].set)) return f;
    return -1;
  endfunction

  function bit cut(int slots);
    int     f = first_change();
    longint span;
    longint previous_end;
    longint idle_from;
    beat_t  kept[$];

    if (f < 0) begin
      dmg_tb_log::fail("the stream holds no change of W or P, so no slot can be cut before one");
      return 0;
    end
    span         = longint'(slots) * frames[f - 1].set.P;
    previous_end = starts[f - 1] + longint'(frames[f - 1].L()) * frames[f - 1].set.P;
    foreach (beats[b]) begin
      if (beats[b].cycle >= starts[f] - span && beats[b].cycle < starts[f]) begin
        dmg_tb_log::fail($sformatf("cycle %0d holds a beat, so %0d slots before %s are not empty", beats[b].cycle,
                                   slots, frames[f].describe()));
        return 0;
      end
    end
    dmg_tb_log::check(starts[f] - span >= previous_end,
                      $sformatf("%0d slots cut before %s reach into %s", slots, frames[f].describe(),
                                frames[f - 1].describe()));

    // Frame f and every frame after it move earlier
    foreach (beats[b]) begin
      beat_t beat = beats[b];
      if (beat.cycle >= starts[f]) beat.cycle -= span;
      kept.push_back(beat);
    end
    beats = kept;
    for (int g = f; g < frames.size(); g++) starts[g] -= span;
    dropped = f;
    dmg_tb_log::note($sformatf("%0d empty slots of P = %0d cut before %s, which the decoder must drop", slots,
                               frames[f - 1].set.P, frames[f].describe()));

    // The next frame must find the decoder idle, at cycle 0 of slot
    // g_last + W + 3 of the old grid or later
    if (f + 1 >= frames.size()) begin
      dmg_tb_log::fail($sformatf("the stream ends with %s, so no frame can take the set after it", frames[f].describe()));
      return 0;
    end
    idle_from = starts[f - 1] + longint'(frames[f - 1].L() + dmg_lb_build::W_MAX + 2) * frames[f - 1].set.P;
    if (starts[f] >= idle_from || starts[f + 1] < idle_from) begin
      dmg_tb_log::fail($sformatf("stimulus: %s at cycle %0d and %s at cycle %0d, the decoder is idle from cycle %0d",
                                 frames[f].describe(), starts[f], frames[f + 1].describe(), starts[f + 1], idle_from));
      return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames of the stream
  // ---------------------------------------------------------------------------
  // Each frame is rebuilt from its beats and must be a whole codeword, and
  // its information columns are what the far decoder must return
  function bit assemble();
    int b      = 0;
    int placed = 0;
    foreach (frames[f]) begin
      dmg_lb_frame frame  = frames[f];
      longint      length = longint'(frame.L()) * frame.set.P;
      int          count  = 0;
      int          due    = 0;
      frame.word = new[frame.L()];
      foreach (frame.word[t]) frame.word[t] = '0;
      while (b < beats.size() && beats[b].cycle < starts[f]) b++;
      while (b < beats.size() && beats[b].cycle < starts[f] + length) begin
        longint offset = beats[b].cycle - starts[f];
        int     p      = int'(offset / frame.set.P);
        int     k      = int'(offset % frame.set.P);
        frame.word[p][k * LANES +: LANES] = beats[b].data;
        beats[b].frame = f;
        count++;
        b++;
      end
      placed += count;
      for (int t = 0; t < frame.L(); t++) due += frame.tail(t) ? 2 * frame.Q() : 4 * frame.Q();
      if (count != due || !dmg_lb_code::is_codeword(frame.set, frame.word)) begin
        dmg_tb_log::fail($sformatf("%s of the stream: %0d beats of %0d due, or not a codeword", frame.describe(),
                                   count, due));
        return 0;
      end
      dmg_tb_log::passed++;
      frame.replayed = new[frame.L()];
      foreach (frame.replayed[t]) begin
        frame.replayed[t] = '0;
        for (int i = 0; i < frame.set.Z; i++) frame.replayed[t][i] = frame.word[t][i];
      end
    end
    if (placed != beats.size()) begin
      dmg_tb_log::fail($sformatf("%0d beats of the stream lie outside every frame", beats.size() - placed));
      return 0;
    end
    return 1;
  endfunction

  // The far set of every frame: W = W_MAX and an I that fits P at this R,
  // drawn again at each new set of the stream
  function bit far_sets();
    dmg_cfg current;
    foreach (frames[f]) begin
      dmg_lb_frame frame = frames[f];
      if (f == 0 && !frame.new_set) begin
        dmg_tb_log::fail("the first frame of the stream carries no new set, so SYNC_SET would never take one");
        return 0;
      end
      if (f > 0 && !frame.new_set && !frame.set.equals(frames[f - 1].set)) begin
        dmg_tb_log::fail($sformatf("%s changes the set without TUSER bit 1", frame.describe()));
        return 0;
      end
      if (frame.new_set) begin
        current   = frame.set.copy();
        current.W = dmg_lb_build::W_MAX;
        current.I = pick(1, dmg_lb_build::most_i(current.W, current.P, current.Q()));
        dmg_tb_log::check(dmg_lb_build::code(current) == CODE_OK,
                          $sformatf("stimulus: far set %s does not fit", current.describe()));
      end
      frame.far_set = current;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver
  // ---------------------------------------------------------------------------
  // IRQ_STATUS.DEC_TAKE polled and cleared, then the next set applied
  task wait_take(dmg_lb_frame frame);
    bit [31:0] data;
    bit        error;
    do begin
      env.far_apb.read(REG_IRQ_STATUS, data, error);
      if (dmg_tb_log::abort) return;
    end while (error || !data[EVENT_DEC_TAKE]);
    dmg_tb_log::check(env.far_apb.last_access > frame.far_sof,
                      $sformatf("DEC_TAKE read in cycle %0d, before %s reached the far line in cycle %0d",
                                env.far_apb.last_access, frame.describe(), frame.far_sof));
    env.far_write(REG_IRQ_STATUS, 32'(1) << EVENT_DEC_TAKE);
  endtask

  task body();
    string       path;
    string       out = env.monitor.out_dir;
    int          slots = dmg_tb_test::plusarg("CUT_SLOTS", 0);
    longint      origin;
    longint      last_cycle;
    int          expected;
    int          taken = -1;
    bit [31:0]   data;
    bit          error;

    env.replay = 1;
    if (!$value$plusargs("STREAM=%s", path)) begin
      dmg_tb_log::fail("no +STREAM file to replay");
      return;
    end
    if (!load(path)) return;
    if (stream_m != M || stream_r != 1 || dmg_lb_build::R != 2 || dmg_lb_build::W_MAX != 16) begin
      dmg_tb_log::fail($sformatf({"the stream comes from M = %0d, R = %0d and the decoder is M = %0d, R = %0d, ",
                                  "W_MAX = %0d, while this test replays R = 1 into R = 2 at W = 16"},
                                 stream_m, stream_r, M, dmg_lb_build::R, dmg_lb_build::W_MAX));
      return;
    end
    if (frames.size() == 0 || beats.size() == 0) begin
      dmg_tb_log::fail("the stream holds no frame");
      return;
    end
    if (slots > 0) begin
      if (!cut(slots)) return;
      save({out, "/stream_cut.txt"});
    end
    if (!assemble() || !far_sets()) return;
    foreach (frames[f]) dmg_tb_log::note($sformatf("frame %0d: coded with %s, decoded with %s", f,
                                                   frames[f].set.describe(), frames[f].far_set.describe()));

    // Line plan from the far reset
    env.reset_both();
    origin     = env.far_release;
    last_cycle = origin + beats[beats.size() - 1].cycle;
    env.budget = last_cycle + longint'(dmg_lb_build::W_MAX + 4) * frames[frames.size() - 1].set.P + 20_000;
    foreach (beats[b])
      env.line.replay_beat(origin + beats[b].cycle, beats[b].data, beats[b].user, beats[b].last,
                           frames[beats[b].frame].magnitude);
    foreach (frames[f]) begin
      frames[f].far_sof = origin + starts[f];
      if (f != dropped) env.far.expect_frame(frames[f]);
    end

    // Sets as the receiver takes them
    env.far_sync_set(1);
    foreach (frames[f]) begin
      if (!frames[f].new_set) continue;
      if (taken >= 0) wait_take(frames[taken]);
      if (dmg_tb_log::abort) return;
      env.apply_dec(frames[f].far_set);
      dmg_tb_log::check(env.far_apb.last_access < frames[f].far_sof,
                        $sformatf("stimulus: APPLY_DEC of %s ended in cycle %0d, after %s reached the far line",
                                  frames[f].far_set.describe(), env.far_apb.last_access, frames[f].describe()));
      taken = f;
    end
    env.wait_quiet();

    // Every frame but the dropped one decoded with its own set
    expected = frames.size() - (dropped >= 0);
    dmg_tb_log::check(env.far.frames_taken == expected && env.far.frames_compared == expected,
                      $sformatf("%0d frames taken and %0d compared bit for bit, %0d expected", env.far.frames_taken,
                                env.far.frames_compared, expected));
    if (dropped >= 0) begin
      env.far_apb.read(REG_CNT_CADENCE, data, error);
      dmg_tb_log::note($sformatf("far CNT_CADENCE %0d after the drop", data));
      env.far_apb.read(REG_STATUS, data, error);
      dmg_tb_log::check(!error && data[STATUS_DEC_IDLE] && !data[STATUS_DEC_WAIT] && !data[STATUS_DEC_PENDING],
                        $sformatf("far STATUS 0x%08h at the end, idle, not waiting and no set pending expected", data));
      env.far_expect(REG_DEC_ACTIVE, active_word(frames[dropped + 1].far_set), 32'h00FF_FFFF,
                     "set taken by the frame after the drop");
    end
    env.finish(dropped < 0, dropped >= 0 ? 1 : 0);
  endtask
endclass
