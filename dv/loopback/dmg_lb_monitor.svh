// =============================================================================
// dmg_lb_monitor.svh : coded output against the grid, the set and the encoder
// =============================================================================

typedef class dmg_lb_far_check;

// A frame must start in exactly the first slot that the Codec
// Specification, section 11.4, allows. That slot follows from the cycle in
// which position 0 of the frame was complete, which is never late.
class dmg_lb_monitor;
  virtual dmg_coded_if #(LANES) vif;
  virtual dmg_ctl_if            ctl;
  virtual dmg_parity_if #(M)    parity;
  dmg_lb_source                 source;
  dmg_lb_far_check              far;
  int                           delay;
  string                        out_dir = "";

  // Cut of the line before the first change of W or P. The far decoder
  // drops every start of frame that reaches it before it is idle, and
  // far_idle is the first far cycle at which it is.
  bit                           cut_planned;
  bit                           far_waiting;
  longint                       far_idle = -1;
  int                           far_drops;
  int                           stream_fd;

  // Encoder grid
  bit                           in_reset = 1;
  longint                       release_cycle = -1;
  longint                       origin_cycle;
  int                           origin_slot;
  int                           period;
  int                           previous_last;
  dmg_cfg                       previous_set;

  dmg_lb_frame                  current;
  dmg_lb_frame                  coded[$];
  int                           dumped;
  int                           truncated;
  longint                       beats;
  int                           late_beats;

  function new(virtual dmg_coded_if #(LANES) vif, virtual dmg_ctl_if ctl, dmg_lb_source source);
    this.vif     = vif;
    this.ctl     = ctl;
    this.source  = source;
    previous_set = new();
  endfunction

  function longint slot_start(int x);
    return origin_cycle + longint'(x - origin_slot) * period;
  endfunction

  // Last sent beat of position L-1, cycle 2Q + n_s - 1 of its slot
  function longint last_beat(dmg_lb_frame frame);
    return frame.sof_cycle + longint'(frame.L() - 1) * frame.set.P + frame.set.slot_beats(frame.L() - 1) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step(longint cycle);
    bit             valid = vif.tvalid === 1'b1;
    bit [LANES-1:0] data  = vif.tdata;
    bit [1:0]       user  = vif.tuser;
    bit             last  = vif.tlast === 1'b1;

    if (ctl.rst_n !== 1'b1) begin
      if (!in_reset) on_reset();
      in_reset = 1;
      dmg_tb_log::check(vif.tvalid === 1'b0, "m_coded_tvalid is high in reset");
      return;
    end
    if (in_reset) begin
      in_reset      = 0;
      release_cycle = cycle;
      origin_cycle  = cycle;
      origin_slot   = 0;
      period        = RESET_PERIOD;
      previous_last = -1;
      previous_set  = new();
      dmg_tb_log::check(!valid, "m_coded_tvalid is high in the first cycle after reset");
    end

    if (current != null && cycle > last_beat(current)) finish(current);

    if (!valid) begin
      if (vif.tdata !== '0 || vif.tuser !== '0 || vif.tlast !== 1'b0)
        dmg_tb_log::fail($sformatf("coded TDATA %h TUSER %b TLAST %b while TVALID is low",
                                   vif.tdata, vif.tuser, vif.tlast));
    end
    if (current == null && valid && user[0]) start(cycle, user);
    if (valid && stream_fd != 0)
      $fdisplay(stream_fd, "beat %0d %0d %0d %h", cycle - release_cycle, user, last, data);
    if (source.accepted.size() > 0) check_overdue(cycle, source.accepted[0]);

    if (current != null) check_beat(cycle, valid, data, user, last);
    else if (valid) dmg_tb_log::fail("coded beat outside every frame");
  endfunction

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------
  // Position 0 must be present at the cutoff of the slot, cycle P_E - 2 of
  // the slot two before it, so P_E + 2 cycles before the slot starts
  function int earliest_slot(dmg_lb_frame frame);
    int     earliest = max_int(previous_last + 1, RESET_SLOTS);
    longint need     = frame.position0_done + period + 2 - origin_cycle;
    if (!frame.set.same_grid(previous_set)) earliest = max_int(earliest, previous_last + ENCODER_GAP + 1);
    if (need > 0) earliest = max_int(earliest, origin_slot + int'((need + period - 1) / period));
    return earliest;
  endfunction

  // A frame whose first allowed slot has passed without its start of frame
  function void check_overdue(longint cycle, dmg_lb_frame frame);
    int earliest;
    if (frame.position0_done < 0 || frame.start_overdue) return;
    earliest = earliest_slot(frame);
    if (cycle <= slot_start(earliest)) return;
    frame.start_overdue = 1;
    dmg_tb_log::fail($sformatf("%s did not start in encoder slot %0d (cycle %0d), the first slot allowed",
                               frame.describe(), earliest, slot_start(earliest)));
  endfunction

  function void start(longint cycle, bit [1:0] user);
    dmg_lb_frame frame;
    longint      offset = cycle - origin_cycle;
    int          slot;
    int          earliest;

    if (source.accepted.size() == 0) begin
      dmg_tb_log::fail("coded start of frame without a frame of information");
      return;
    end
    frame = source.accepted.pop_front();

    // Slot of the start and the first slot the rules allow
    dmg_tb_log::check(offset % period == 0,
                      $sformatf("%s starts at cycle %0d, off the encoder grid (origin %0d, P_E %0d)",
                                frame.describe(), cycle, origin_cycle, period));
    slot     = origin_slot + int'(offset / period);
    earliest = earliest_slot(frame);
    dmg_tb_log::check(slot == earliest,
                      $sformatf({"%s starts in encoder slot %0d, the first slot allowed is %0d ",
                                 "(previous last slot %0d, position 0 present in cycle %0d)"},
                                frame.describe(), slot, earliest, previous_last, frame.position0_done));
    dmg_tb_log::check(user[1] == frame.new_set,
                      $sformatf("%s: start of frame TUSER bit 1 is %0b, expected %0b", frame.describe(),
                                user[1], frame.new_set));

    frame.cutoff_zero = cycle - period - 2;
    if (cut_planned && coded.size() > 0 && !frame.set.same_grid(previous_set)) cut(cycle, frame);
    if (frame.set.P != period) begin
      origin_cycle = cycle;
      origin_slot  = slot;
      period       = frame.set.P;
    end
    previous_last    = slot + frame.L() - 1;
    previous_set     = frame.set.copy();
    frame.started    = 1;
    frame.sof_cycle  = cycle;
    frame.start_slot = slot;
    frame.far_sof    = cycle + delay;
    frame.word       = new[frame.L()];
    foreach (frame.word[t]) frame.word[t] = '0;
    current = frame;
    coded.push_back(frame);
    if (stream_fd != 0) $fdisplay(stream_fd, "frame %0d %0d %s", cycle - release_cycle, user[1], set_fields(frame.set));
    dmg_tb_log::note($sformatf("coded: %s starts in slot %0d at cycle %0d, at the far line in cycle %0d",
                               frame.describe(), slot, cycle, frame.far_sof));

    // Far decoder, which drops while it waits for idle after a cut
    if (far_waiting && frame.far_sof < far_idle) begin
      frame.far_dropped = 1;
      far_drops++;
      dmg_tb_log::note($sformatf("far: %s dropped, the decoder is idle from cycle %0d", frame.describe(), far_idle));
      return;
    end
    if (far_waiting)
      dmg_tb_log::note($sformatf("far: %s finds the decoder idle and takes the set", frame.describe()));
    far_waiting = 0;
    far_idle    = frame.far_sof + longint'(frame.L() + frame.decoding().W + 2) * frame.decoding().P;
    far.expect_frame(frame);
  endfunction

  // The frame reaches the far line in slot L + k of the grid of the frame
  // before it, k from 0 to W+1, so it comes after that frame's last position
  // and before the far decoder is idle
  function void cut(longint cycle, dmg_lb_frame frame);
    dmg_lb_frame previous = coded[coded.size() - 1];
    int          k        = pick(0, previous.decoding().W + 1);
    longint      target   = previous.far_sof + longint'(previous.L() + k) * previous.decoding().P;
    cut_planned = 0;
    if (target - cycle < 1 || target - cycle >= delay || previous.decoding().P != period) begin
      dmg_tb_log::fail($sformatf("stimulus: %s cannot reach the far line in cycle %0d with a line delay of %0d",
                                 frame.describe(), target, delay));
      return;
    end
    dmg_tb_log::note($sformatf("line: %0d empty cycles cut before %s, which reaches the far line in slot %0d after %s",
                               delay - (target - cycle), frame.describe(), previous.L() + k, previous.describe()));
    delay       = int'(target - cycle);
    far_waiting = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  function void check_beat(longint cycle, bit valid, bit [LANES-1:0] data, bit [1:0] user, bit last);
    dmg_lb_frame frame  = current;
    longint      offset = cycle - frame.sof_cycle;
    int          p      = int'(offset / frame.set.P);
    int          k      = int'(offset % frame.set.P);
    int          L      = frame.L();
    int          n      = p < L ? frame.set.beat_at(p, k) : -1;
    bit          due    = n >= 0;
    bit          first  = p == 0 && k == 0;
    bit          ending = p == L - 1 && k == frame.set.slot_beats(L - 1) - 1;

    if (valid != due) begin
      dmg_tb_log::fail($sformatf("%s: coded TVALID %0b at position %0d cycle %0d of its slot, expected %0b",
                                 frame.describe(), valid, p, k, due));
      return;
    end
    if (!valid) return;
    beats++;
    frame.word[p][n * LANES +: LANES] = data;
    if (user != {frame.new_set && first, first} || last != ending)
      dmg_tb_log::fail($sformatf("%s: position %0d beat %0d at cycle %0d of its slot has TUSER %b TLAST %0b",
                                 frame.describe(), p, n, k, user, last));
  endfunction

  // ---------------------------------------------------------------------------
  // Frame end
  // ---------------------------------------------------------------------------
  function void finish(dmg_lb_frame frame);
    column_t   info[];
    position_t expected[];
    string     path;
    int        wrong = 0;
    int        first_position = -1;

    current        = null;
    frame.complete = 1;
    complete_parity(frame);
    frame.coded_info(info);
    late_beats += frame.late_beats();
    dmg_code::encode(frame.set, info, expected);
    foreach (expected[t]) begin
      if (expected[t] != frame.word[t]) begin
        wrong++;
        if (first_position < 0) first_position = t;
      end
    end
    if (wrong != 0) begin
      position_t seen = frame.word[first_position];
      position_t want = expected[first_position];
      int        bit_index = 0;
      while (seen[bit_index] == want[bit_index]) bit_index++;
      dmg_tb_log::fail($sformatf({"%s: %0d coded positions differ from the model encoder on the ",
                                  "information due, first position %0d bit %0d (seen %0d)"},
                                 frame.describe(), wrong, first_position, bit_index, seen[bit_index]));
    end else begin
      dmg_tb_log::passed++;
    end
    dmg_tb_log::check(dmg_lb_code::is_codeword(frame.set, frame.word),
                      $sformatf("%s: the coded frame is not a codeword of its J", frame.describe()));

    if (out_dir.len() == 0) return;
    path = $sformatf("%s/coded_%03d.txt", out_dir, dumped);
    if (dmg_code::dump_word(path, frame.set, frame.word) != 0) begin
      dmg_tb_log::fail($sformatf("cannot write %s", path));
      return;
    end
    dumped++;
    dmg_tb_log::check(header_j(path) == frame.set.J,
                      $sformatf("%s: %s has no header line // J = %0d", frame.describe(), path, frame.set.J));
  endfunction

  // The H check and the comparison with the model's encoder need the whole
  // codeword, so the punctured parity beats are taken from the columns that
  // the encoder computed, one per position in send order, and every sent
  // parity beat must equal its beat of the column.
  function void complete_parity(dmg_lb_frame frame);
    int      z     = frame.set.Z;
    int      wrong = 0;
    string   first = "";
    column_t column;
    for (int t = 0; t < frame.L(); t++) begin
      if (!next_parity(column)) begin
        if (frame.set.punctured())
          dmg_tb_log::fail($sformatf("%s: no parity column probed for position %0d, so its punctured beats are unknown",
                                     frame.describe(), t));
        return;
      end
      for (int b = 0; b < z; b++) begin
        if (!frame.set.parity_sent(t, b / LANES)) begin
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

  // J of a dump's header, -1 without a J line
  function int header_j(string path);
    int    fd = $fopen(path, "r");
    int    J  = -1;
    string line;
    if (fd == 0) return -1;
    while ($fgets(line, fd) > 0 && line.substr(0, 1) == "//")
      if (line.substr(0, 6) == "// J = ") J = line.substr(7, line.len() - 1).atoi();
    $fclose(fd);
    return J;
  endfunction

  // ---------------------------------------------------------------------------
  // Recorded stream
  // ---------------------------------------------------------------------------
  // W I P L T J Z and the 32 table entries, n = 8e + 2j + c
  static function string set_fields(dmg_cfg set);
    string text = $sformatf("%0d %0d %0d %0d %0d %0d %0d", set.W, set.I, set.P, set.L, set.T, set.J, set.Z);
    for (int n = 0; n < TABLE_ENTRIES; n++) text = {text, $sformatf(" %0d", set.entry(n))};
    return text;
  endfunction

  // Reset ends the frame on the output and every frame not yet started
  function void on_reset();
    if (current != null) begin
      current.truncated = 1;
      far.truncate(current);
      truncated++;
      dmg_tb_log::note($sformatf("coded: %s cut off by the transmitter reset", current.describe()));
    end
    current    = null;
    late_beats = 0;
    source.accepted.delete();
  endfunction

  function bit quiet();
    return current == null && source.accepted.size() == 0;
  endfunction
endclass
