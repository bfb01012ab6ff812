// =============================================================================
// dmg_tb_codec.svh : information driver, coded and hard-decision monitors
// =============================================================================

// -----------------------------------------------------------------------------
// One frame of information
// -----------------------------------------------------------------------------
typedef enum int {
  INFO_RANDOM,
  INFO_WALKING,
  INFO_ZERO
} info_kind_e;

class dmg_tb_info_frame;
  int          id;
  dmg_tb_set   set;
  bit          new_set;
  info_kind_e  kind;
  column_t     info[];

  // Errors: an early TLAST, excess beats after a missing TLAST, a beat held
  // past its cutoff
  int          early_position = -1;
  int          early_beat;
  int          extra_beats    = -1;
  int          late_position  = -1;
  int          late_beat;

  // A beat held until exactly the cutoff cycle of its position, which must
  // be position 2 or later so that the start is seen in time
  int          cutoff_position = -1;
  int          cutoff_beat;

  // Pauses of TVALID: percent of cycles inside the frame, longest pause
  // before its first beat
  int          pause_percent  = 25;
  int          lead_most      = 0;

  // Looped at a constant magnitude whatever the noise case of the loop
  bit          noise_free;

  // Filled by the driver and the coded monitor
  longint      accepted[][INFO_BEATS];
  bit          begun;
  bit          lost;
  longint      sof            = -1;
  dmg_cfg      coded_set;
  position_t   word[];
  int          beats_seen;
  bit          complete;
  bit          clean_loop;
  dmg_tb_frame line;

  function new(dmg_tb_set set, info_kind_e kind = INFO_RANDOM, int offset = 0);
    this.set  = set.copy();
    this.kind = kind;
    info      = new[set.L - set.tails()];
    accepted  = new[set.L - set.tails()];
    word      = new[set.L];
    foreach (accepted[p, b]) accepted[p][b] = -1;
    foreach (word[t]) word[t] = '0;
    foreach (info[p]) begin
      info[p] = '0;
      case (kind)
        INFO_WALKING: info[p][(p + offset) % set.Z] = 1'b1;
        INFO_RANDOM:  for (int k = 0; k < set.Z; k++) info[p][k] = 1'($urandom());
        default: ;
      endcase
    end
  endfunction

  // Information beats of a position, Q of the frame's set
  function int beats();
    return set.quarters();
  endfunction

  function int info_positions();
    return set.L - set.tails();
  endfunction

  function bit ends_early(int p, int b);
    return early_position >= 0 && (p > early_position || (p == early_position && b > early_beat));
  endfunction

  // Cutoff of position p in slot s, cycle P - 2 of slot s - 2, from the start
  // seen on the coded output. Slot s - 2 of position 1 lies before the start,
  // on the previous frame's grid, and its cycle P - 2 is still two cycles
  // before the start whatever that P was. Position 0 is present by the start.
  function longint cutoff(int p);
    if (p == 0) return sof - 2;
    return sof + longint'(p - 1) * set.P - 2;
  endfunction

  // Beats accepted by their cutoff keep their place, the rest are zero
  function column_t used(int p);
    column_t column = '0;
    for (int b = 0; b < beats(); b++)
      if (accepted[p][b] >= 0 && accepted[p][b] <= cutoff(p))
        column[b * HARD_LANES +: HARD_LANES] = info[p][b * HARD_LANES +: HARD_LANES];
    return column;
  endfunction

  // A beat is late when its cutoff finds it neither taken nor zero filled by
  // an early TLAST taken before
  function int late_beats();
    int count = 0;
    foreach (accepted[p, b]) begin
      bit taken;
      bit filled;
      if (b >= beats()) continue;
      taken  = accepted[p][b] >= 0 && accepted[p][b] <= cutoff(p);
      filled = ends_early(p, b) && accepted[early_position][early_beat] >= 0 &&
                   accepted[early_position][early_beat] <= cutoff(p);
      if (!taken && !filled) count++;
    end
    return count;
  endfunction

  function int last_errors();
    return int'(early_position >= 0) + int'(extra_beats >= 0);
  endfunction

  // Sent beats of the frame, 2Q information beats of every position that
  // carries information and the parity beats that the masks leave sent
  function int beats_due();
    int count = 0;
    for (int t = 0; t < set.L; t++) count += (set.is_tail(t) ? 0 : 2 * set.quarters()) + set.n_sent(t);
    return count;
  endfunction

  function string describe();
    string text = $sformatf("information frame %0d %s %s", id, set.describe(), kind.name());
    if (early_position >= 0) text = {text, $sformatf(", TLAST on position %0d beat %0d", early_position, early_beat)};
    if (extra_beats >= 0) text = {text, $sformatf(", TLAST missing, %0d excess beats", extra_beats)};
    if (late_position >= 0) text = {text, $sformatf(", beat %0d of position %0d late", late_beat, late_position)};
    if (cutoff_position >= 0)
      text = {text, $sformatf(", beat %0d of position %0d in its cutoff cycle", cutoff_beat, cutoff_position)};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Information driver
// -----------------------------------------------------------------------------
// TVALID stays high until TREADY takes the beat. Pauses fall between beats
// and before the first beat of a frame.
class dmg_tb_info_driver;
  virtual dmg_info_if #(HARD_LANES) vif;
  dmg_tb_coverage                   coverage;

  dmg_tb_info_frame                 queue[$];
  dmg_tb_info_frame                 current;
  dmg_tb_info_frame                 begun[$];
  int                               frames;
  int                               position;
  int                               beat;
  int                               extra;
  bit                               valid;
  int                               pause;
  bit                               idled;

  // Random frames of the encoder's set whenever the queue runs dry
  bit                               background = 1;
  dmg_tb_set                        encoder_set;
  bit                               encoder_new_set;

  longint                           beats_accepted;
  longint                           ready_low;

  function new(virtual dmg_info_if #(HARD_LANES) vif);
    this.vif    = vif;
    encoder_set = new();
  endfunction

  function void send(dmg_tb_info_frame frame);
    frame.id = frames++;
    queue.push_back(frame);
  endfunction

  function bit empty();
    return current == null && queue.size() == 0;
  endfunction

  // The set that the next frame takes, marked new after an APPLY_ENC
  function void applied(dmg_tb_set set);
    encoder_set     = set.copy();
    encoder_new_set = 1;
  endfunction

  function dmg_tb_info_frame next_frame();
    dmg_tb_info_frame frame;
    if (queue.size() == 0) begin
      if (!background) return null;
      frame = new(encoder_set, INFO_RANDOM);
      frame.lead_most = pick(0, 2) == 0 ? 3 * encoder_set.P : 4;
      send(frame);
    end
    frame = queue.pop_front();
    frame.new_set   = encoder_new_set;
    encoder_new_set = 0;
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: every frame sent so far is abandoned
  // ---------------------------------------------------------------------------
  function void on_reset();
    if (current != null) current.lost = 1;
    foreach (queue[k]) queue[k].lost = 1;
    foreach (begun[k]) begun[k].lost = 1;
    queue.delete();
    begun.delete();
    current         = null;
    valid           = 0;
    pause           = 0;
    extra           = 0;
    encoder_set     = new();
    encoder_new_set = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(vif.drv_cb);
      step(now());
    end
  endtask

  function void step(longint cycle);
    if (valid) begin
      if (vif.drv_cb.tready === 1'b1) accept(cycle - 1);
      else ready_low++;
    end

    if (current == null) begin
      current = next_frame();
      if (current == null) begin
        drive_idle();
        return;
      end
      position      = 0;
      beat          = 0;
      extra         = 0;
      pause         = pick(0, current.lead_most);
    end

    if (!valid) begin
      if (pause > 0 || held(cycle)) begin
        pause--;
        idled = 1;
        drive_idle();
        return;
      end
      if (coverage != null && extra == 0) coverage.cg_pause.sample(position != 0 || beat != 0, idled);
      idled = 0;
    end
    drive_beat();
  endfunction

  // A planned late beat waits for the cycle after its cutoff, and a beat
  // planned for the cutoff cycle waits for that cycle
  function bit held(longint cycle);
    if (extra > 0) return 0;
    if (current.late_position == position && current.late_beat == beat)
      return current.sof < 0 || cycle <= current.cutoff(position);
    if (current.cutoff_position == position && current.cutoff_beat == beat)
      return current.sof < 0 || cycle < current.cutoff(position);
    return 0;
  endfunction

  function void drive_beat();
    bit [HARD_LANES-1:0] data;
    bit                  last;
    if (extra > 0) begin
      for (int k = 0; k < HARD_LANES; k += 32) data[k +: 32] = $urandom();
      last = extra == 1;
    end else begin
      data = current.info[position][beat * HARD_LANES +: HARD_LANES];
      last = (current.early_position == position && current.early_beat == beat) ||
             (current.extra_beats < 0 && position == current.info_positions() - 1 && beat == current.beats() - 1);
    end
    valid = 1;
    vif.drv_cb.tvalid <= 1'b1;
    vif.drv_cb.tdata  <= data;
    vif.drv_cb.tlast  <= last;
  endfunction

  function void drive_idle();
    bit [HARD_LANES-1:0] data;
    for (int k = 0; k < HARD_LANES; k += 32) data[k +: 32] = $urandom();
    valid = 0;
    vif.drv_cb.tvalid <= 1'b0;
    vif.drv_cb.tdata  <= data;
    vif.drv_cb.tlast  <= 1'($urandom_range(1));
  endfunction

  // Handshake in the given cycle
  function void accept(longint cycle);
    valid = 0;
    beats_accepted++;
    if (current == null) return;
    if (extra > 0) begin
      extra--;
      if (extra == 0) finish_frame();
      return;
    end
    if (position == 0 && beat == 0) begin
      current.begun = 1;
      begun.push_back(current);
    end
    current.accepted[position][beat] = cycle;
    if (current.early_position == position && current.early_beat == beat) begin
      finish_frame();
      return;
    end
    if (position == current.info_positions() - 1 && beat == current.beats() - 1) begin
      if (current.extra_beats > 0) extra = current.extra_beats;
      else finish_frame();
      return;
    end
    beat++;
    if (beat == current.beats()) begin
      beat = 0;
      position++;
    end
    pause = pick(0, 99) < current.pause_percent ? pick(1, 3) : 0;
  endfunction

  function void finish_frame();
    current = null;
    pause   = 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Coded output monitor
// -----------------------------------------------------------------------------
// Places every coded beat from its frame's start, checks the frame's
// information against what was sent, dumps it for the H check and, with
// loop set, feeds it back into the line input one cycle later.
class dmg_tb_coded_monitor;
  virtual dmg_ctl_if            ctl;
  virtual dmg_coded_if #(LANES) vif;
  virtual dmg_parity_if #(M)    parity;
  dmg_tb_info_driver            driver;
  dmg_tb_line_driver            line;
  dmg_tb_stimulus               stimulus;
  dmg_tb_coverage               coverage;

  string                        out_dir;
  int                           dumps;
  dmg_tb_info_frame             running;
  dmg_tb_info_frame             previous;
  dmg_tb_info_frame             done[$];
  bit                           in_reset;
  longint                       release_cycle;

  // Loopback: constant magnitude, or a noise case when noise_case >= 0
  bit                           loop;
  int                           loop_magnitude = 20;
  int                           noise_case     = -1;
  byte                          magnitude[];
  dmg_tb_info_frame             looped[$];

  // Counter values expected since the last clear
  longint                       late_expected;
  longint                       last_expected;
  longint                       frames_checked;
  longint                       info_errors;

  function new(virtual dmg_ctl_if ctl, virtual dmg_coded_if #(LANES) vif, dmg_tb_info_driver driver,
               string out_dir);
    this.ctl     = ctl;
    this.vif     = vif;
    this.driver  = driver;
    this.out_dir = out_dir;
  endfunction

  function void on_reset();
    if (running != null) running.lost = 1;
    running       = null;
    late_expected = 0;
    last_expected = 0;
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      if (ctl.rst_n !== 1'b1) begin
        in_reset = 1;
        continue;
      end
      if (in_reset) begin
        in_reset      = 0;
        release_cycle = now();
        previous      = null;
      end
      step(now());
    end
  endtask

  function void step(longint cycle);
    bit             valid = vif.tvalid === 1'b1;
    bit [LANES-1:0] data  = vif.tdata;
    bit [1:0]       user  = vif.tuser;
    bit             last  = vif.tlast === 1'b1;
    longint         relative;
    int             t;
    int             k;
    int             n;
    bit             ending;

    if (!valid) return;
    if (user[0]) start(cycle, user[1]);
    if (running == null) begin
      dmg_tb_log::fail($sformatf("coded beat at cycle %0d outside a frame", cycle));
      return;
    end

    // Beat n of the position at cycle k of its slot under the frame's masks
    relative = cycle - running.sof;
    t        = int'(relative / running.set.P);
    k        = int'(relative % running.set.P);
    n        = t < running.set.L ? running.coded_set.beat_at(t, k) : -1;
    if (n < 0) begin
      dmg_tb_log::fail($sformatf("%s: coded beat off the cadence at position %0d cycle %0d of its slot",
                                 running.describe(), t, k));
      return;
    end
    ending = t == running.set.L - 1 && k == running.coded_set.slot_beats(t) - 1;
    dmg_tb_log::check(last == ending,
                      $sformatf("%s: coded TLAST %0b on position %0d beat %0d at cycle %0d of its slot",
                                running.describe(), last, t, n, k));
    dmg_tb_log::check(user[1] == 1'b0 || user[0],
                      $sformatf("%s: new-set bit without start of frame", running.describe()));
    running.word[t][beat_bit(n, running.set.quarters(), 0) +: LANES] = data;
    running.beats_seen++;
    if (loop && running.line != null) feed(running, t, n, data);
    if (ending) finish(running);
  endfunction

  function void start(longint cycle, bit new_set);
    if (running != null)
      dmg_tb_log::fail($sformatf("%s: start of frame after %0d of %0d coded beats", running.describe(),
                                 running.beats_seen, running.beats_due()));
    running = null;
    while (driver.begun.size() > 0 && running == null) begin
      dmg_tb_info_frame next = driver.begun.pop_front();
      if (!next.lost) running = next;
    end
    if (running == null) begin
      dmg_tb_log::fail($sformatf("coded start of frame at cycle %0d, no information frame begun", cycle));
      return;
    end
    running.sof       = cycle;
    running.coded_set = running.set.model_cfg();
    check_start(running);
    dmg_tb_log::check(new_set == running.new_set,
                      $sformatf("%s: coded new-set bit %0b, expected %0b", running.describe(), new_set,
                                running.new_set));
    if (loop) open_loop(running, cycle);
  endfunction

  // Frames start on the grid of the previous frame's P, after its last
  // position and, across a W or P change, after 19 empty slots. The first
  // frame after reset waits 64 + 19 slots of 16 cycles.
  function void check_start(dmg_tb_info_frame frame);
    longint gap;
    longint least;
    int     period;
    if (previous == null) begin
      gap    = frame.sof - release_cycle;
      period = 16;
      least  = longint'(64 + ENC_SLOTS) * period;
    end else begin
      gap    = frame.sof - previous.sof;
      period = previous.set.P;
      if (coverage != null) begin
        coverage.sample_change(1, previous.set.J, frame.set.J, gap == longint'(previous.set.L) * period);
        coverage.sample_z_change(1, previous.set.Z, frame.set.Z, gap == longint'(previous.set.L) * period);
      end
      least  = longint'(previous.set.L) * period;
      if (!frame.set.same_grid(previous.set)) least = longint'(previous.set.L + ENC_SLOTS) * period;
    end
    dmg_tb_log::check(gap % period == 0 && gap >= least,
                      $sformatf("%s: coded start %0d cycles after %s, expected a multiple of %0d and at least %0d",
                                frame.describe(), gap, previous == null ? "reset" : "the previous start",
                                period, least));
    previous = frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame checks and dump
  // ---------------------------------------------------------------------------
  // Information column of a coded position, bits 0 to Z - 1
  static function column_t information(dmg_tb_info_frame frame, int p);
    column_t column = '0;
    for (int b = 0; b < frame.set.Z; b++) column[b] = frame.word[p][b];
    return column;
  endfunction

  function void finish(dmg_tb_info_frame frame);
    int        wrong = 0;
    string     first = "";
    string     path;
    dmg_cfg    cfg   = frame.set.model_cfg();
    running = null;
    dmg_tb_log::check(frame.beats_seen == frame.beats_due(),
                      $sformatf("%s: %0d of %0d coded beats", frame.describe(), frame.beats_seen, frame.beats_due()));
    complete_parity(frame);

    // Information at its own place, late and zero-filled beats zero
    for (int p = 0; p < frame.info_positions(); p++) begin
      column_t expected = frame.used(p);
      if (information(frame, p) != expected) begin
        if (wrong == 0)
          for (int i = 0; i < frame.set.Z && first == ""; i++)
            if (frame.word[p][i] != expected[i])
              first = $sformatf("position %0d bit %0d (information beat %0d lane %0d) expected %0d",
                                p, i, i / HARD_LANES, i % HARD_LANES, expected[i]);
        wrong++;
      end
    end
    for (int p = frame.info_positions(); p < frame.set.L; p++)
      if (information(frame, p) != '0) wrong++;
    info_errors += wrong;
    dmg_tb_log::check(wrong == 0, $sformatf("%s: %0d coded information columns differ from the information sent, first %s",
                                            frame.describe(), wrong, first));

    late_expected += frame.late_beats();
    last_expected += frame.last_errors();
    frame.complete = 1;
    frames_checked++;
    if (coverage != null) coverage.sample_info(frame);
    done.push_back(frame);

    path = $sformatf("%s/coded_%03d.txt", out_dir, dumps++);
    if (dmg_code::dump_word(path, cfg, frame.word) != 0)
      dmg_tb_log::fail($sformatf("coded frame dump %s cannot be written", path));
  endfunction

  // ---------------------------------------------------------------------------
  // Punctured parity
  // ---------------------------------------------------------------------------
  // The H check needs the whole codeword, so the punctured parity beats are
  // taken from the columns that the encoder computed, one per position in
  // send order, and every sent parity beat must equal its beat of the column.
  function void complete_parity(dmg_tb_info_frame frame);
    dmg_cfg  cfg   = frame.coded_set;
    int      z     = frame.set.Z;
    int      wrong = 0;
    string   first = "";
    column_t column;
    for (int t = 0; t < frame.set.L; t++) begin
      if (!next_parity(column)) begin
        if (cfg.punctured())
          dmg_tb_log::fail($sformatf("%s: no parity column probed for position %0d, so its punctured beats are unknown",
                                     frame.describe(), t));
        return;
      end
      for (int b = 0; b < z; b++) begin
        if (!cfg.parity_sent(t, b / LANES)) begin
          frame.word[t][z + b] = column[b];
        end else if (frame.word[t][z + b] != column[b]) begin
          if (wrong == 0)
            first = $sformatf("position %0d parity bit %0d (parity beat %0d lane %0d) sent %0d, computed %0d", t, b,
                              b / LANES, b % LANES, frame.word[t][z + b], column[b]);
          wrong++;
        end
      end
    end
    dmg_tb_log::check(wrong == 0, $sformatf("%s: %0d sent parity bits differ from the columns the encoder computed, first %s",
                                            frame.describe(), wrong, first));
  endfunction

  // Next parity column of the encoder, 0 when none was probed
  function bit next_parity(output column_t column);
    column = '0;
    if (parity == null || parity.column.size() == 0) return 0;
    column = column_t'(parity.column.pop_front());
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Loopback into the line input
  // ---------------------------------------------------------------------------
  function void open_loop(dmg_tb_info_frame frame, longint cycle);
    bit          noisy = noise_case >= 0 && !frame.noise_free;
    dmg_tb_frame one   = new(frame.set, noisy ? DATA_NOISY : DATA_CODEWORD);
    int          count = frame.set.L * BITS;
    one.llr       = new[count];
    one.start_at  = cycle + 1;
    one.new_set   = frame.new_set;
    magnitude     = new[count];
    if (noisy) stimulus.cases[noise_case % stimulus.cases.size()].draw(count, magnitude, 0);
    else foreach (magnitude[n]) magnitude[n] = byte'(loop_magnitude);
    foreach (one.llr[n]) one.llr[n] = 0;
    frame.line       = one;
    frame.clean_loop = !noisy;
    looped.push_back(frame);
    line.send(one);
  endfunction

  function void feed(dmg_tb_info_frame frame, int t, int k, bit [LANES-1:0] data);
    int first = t * BITS + beat_bit(k, frame.set.quarters(), 0);
    for (int i = 0; i < LANES; i++)
      frame.line.llr[first + i] = dmg_tb_stimulus::signed_value(magnitude[first + i], data[i]);
  endfunction

  function string figures();
    return $sformatf("coded frames checked %0d, dumped %0d, information columns wrong %0d", frames_checked,
                     dumps, info_errors);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Hard-decision monitor
// -----------------------------------------------------------------------------
// Collects the information decisions of every looped frame that the
// decoder accepted and compares them bit by bit with the information the
// encoder used. A frame looped at a constant magnitude is compared beat by
// beat. A frame looped through noise is compared once its last position is
// out, and only when no position carried UNSAT, since decoding may fail at
// the Eb/N0 of the case.
class dmg_tb_hard_monitor;
  virtual dmg_ctl_if              ctl;
  virtual dmg_out_if #(OUT_WIDTH) vif;
  dmg_tb_coded_monitor            coded;

  dmg_tb_info_frame               running;
  column_t                        decided[];
  bit                             running_unsat;
  int                             position;
  int                             beat;
  longint                         frames_compared;
  longint                         bits_compared;
  longint                         noisy_errors;
  longint                         noisy_compared;
  longint                         noisy_unsat;

  function new(virtual dmg_ctl_if ctl, virtual dmg_out_if #(OUT_WIDTH) vif, dmg_tb_coded_monitor coded);
    this.ctl   = ctl;
    this.vif   = vif;
    this.coded = coded;
  endfunction

  function void on_reset();
    running = null;
    beat    = 0;
    coded.looped.delete();
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      if (ctl.rst_n === 1'b1) step();
    end
  endtask

  function void step();
    bit [OUT_WIDTH-1:0] data = vif.tdata;
    bit [3:0]           user = vif.tuser;

    // Positions are apart by at least 3Q idle cycles, so an idle cycle ends one
    if (vif.tvalid !== 1'b1) begin
      beat = 0;
      return;
    end
    if (user[0] && beat == 0) begin
      running  = null;
      position = 0;
      while (coded.looped.size() > 0 && running == null) begin
        dmg_tb_info_frame next = coded.looped.pop_front();
        if (next.line != null && next.line.scheduled && next.line.fate == FATE_ACCEPTED) running = next;
      end
      if (running != null) begin
        decided = new[running.info_positions()];
        foreach (decided[p]) decided[p] = '0;
        running_unsat = 0;
      end
    end
    if (running != null) begin
      running_unsat |= user[2];
      if (!user[1] && position < running.info_positions()) compare(data);
    end
    beat++;
    if (beat == (running != null ? out_beats(running.set.quarters()) : out_beats(vif.quarters))) begin
      beat = 0;
      position++;
      if (running != null && position == running.set.L) begin
        frames_compared++;
        if (!running.clean_loop) close_noisy();
        running = null;
      end
    end
  endfunction

  function void compare(bit [OUT_WIDTH-1:0] data);
    column_t expected = running.used(position);
    for (int i = 0; i < OUT_WIDTH && i < HARD_LANES; i++) begin
      bit want = expected[beat * HARD_LANES + i];
      decided[position][beat * HARD_LANES + i] = data[i];
      bits_compared++;
      if (data[i] == want) continue;
      if (running.clean_loop)
        dmg_tb_log::fail($sformatf("%s: hard decision of position %0d beat %0d lane %0d is %0d, %0d was sent",
                                   running.describe(), position, beat, i, data[i], want));
      else noisy_errors++;
    end
  endfunction

  // A frame looped through noise without UNSAT must carry the information sent
  function void close_noisy();
    int wrong = 0;
    int first = -1;
    if (running_unsat) begin
      noisy_unsat++;
      return;
    end
    foreach (decided[p]) begin
      if (decided[p] != running.used(p)) begin
        wrong++;
        if (first < 0) first = p;
      end
    end
    if (wrong != 0) begin
      dmg_tb_log::fail($sformatf({"%s: no position carries UNSAT, yet the decisions of %0d positions differ ",
                                  "from the information sent, first position %0d"}, running.describe(), wrong,
                                 first));
      return;
    end
    dmg_tb_log::passed++;
    noisy_compared++;
  endfunction

  function string figures();
    return $sformatf({"hard decisions: %0d looped frames, %0d bits compared, %0d wrong after noise, ",
                      "%0d frames through noise compared bit for bit, %0d with UNSAT"},
                     frames_compared, bits_compared, noisy_errors, noisy_compared, noisy_unsat);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Variant A parts of the environment
// -----------------------------------------------------------------------------
class dmg_tb_codec;
  dmg_tb_info_driver   driver;
  dmg_tb_coded_monitor coded;
  dmg_tb_hard_monitor  hard;

  function new(virtual dmg_ctl_if ctl, virtual dmg_info_if #(HARD_LANES) info_if,
               virtual dmg_coded_if #(LANES) coded_if, virtual dmg_out_if #(OUT_WIDTH) out_if,
               dmg_tb_line_driver line, dmg_tb_stimulus stimulus, dmg_tb_coverage coverage, string out_dir);
    driver          = new(info_if);
    driver.coverage = coverage;
    coded           = new(ctl, coded_if, driver, out_dir);
    coded.line      = line;
    coded.stimulus  = stimulus;
    coded.coverage  = coverage;
    hard            = new(ctl, out_if, coded);
  endfunction

  task start();
    fork
      driver.run();
      coded.run();
      hard.run();
    join_none
  endtask

  function void on_reset();
    driver.on_reset();
    coded.on_reset();
    hard.on_reset();
  endfunction

  function void report();
    dmg_tb_log::note(coded.figures());
    dmg_tb_log::note(hard.figures());
    dmg_tb_log::note($sformatf("information beats accepted %0d, cycles held by TREADY %0d",
                               driver.beats_accepted, driver.ready_low));
  endfunction
endclass
