// =============================================================================
// dmg_lb_source.svh : information source with pauses, under backpressure
// =============================================================================

// By default the pauses inside a frame add up to at most P - 5 cycles per
// position, so that no beat reaches the encoder late. With late_percent a
// pause from P cycles up to (8/Q + 2) slots, past the reach of the 8-beat
// buffer, may come before any beat after position 0, and the TLAST plan of a
// frame may end it early or leave TLAST off. With
// cutoff_percent the last beat of a position may be held back until one
// cycle before, at or one cycle after its cutoff. The coded information then
// follows from the accept cycle of every beat (dmg_lb_frame).
class dmg_lb_source;
  localparam int BUFFER_BEATS = 8;

  typedef enum int {
    LAST_ON_TIME,
    LAST_EARLY,
    LAST_MISSING
  } last_plan_e;

  virtual dmg_info_if #(INFO_LANES) vif;
  virtual dmg_ctl_if                ctl;
  dmg_lb_sets                       sets;

  // Plan
  int                               to_send;
  int                               gap_max;
  int                               gap_zero_percent = 30;
  int                               pause_percent    = 25;
  int                               late_percent     = 0;
  int                               cutoff_percent   = 0;
  int                               magnitude        = -1;
  last_plan_e                       last_plans[$];
  bit                               random_last;
  longint                           first_beat_at = -1;
  bit                               hold;

  // Frames whose first beat was accepted, in order, for the coded monitor
  dmg_lb_frame                      accepted[$];
  dmg_lb_frame                      all[$];
  int                               frames;

  // Running frame
  dmg_lb_frame                      current;
  last_plan_e                       last_plan;
  int                               early_index;
  int                               excess_left;
  bit                               open;
  int                               position;
  int                               beat;
  int                               pause_left;
  int                               budget;
  bit                               in_reset = 1;
  longint                           release_cycle = -1;

  // CTRL.ENC_EN as written, each value held from the cycle after its access
  bit                               enc_en = 1;
  bit                               enc_en_next[$];
  longint                           enc_en_from[$];

  // Beats held for their cutoff, and those accepted one cycle before, at and
  // one cycle after it
  bit                               aimed;
  int                               aim_offset;
  int                               aims;
  int                               near_cutoff[3];

  // TLAST errors since the last transmitter reset
  int                               last_errors;
  int                               excess_beats;
  int                               held_cycles;

  // Values for the next cycle
  bit                               next_valid;
  bit [INFO_LANES-1:0]              next_data;
  bit                               next_last;

  // A beat on the bus that TREADY has not taken, and aims given up for it
  bit                               waiting;
  bit [INFO_LANES-1:0]              waiting_data;
  bit                               waiting_last;
  int                               aims_dropped;

  function new(virtual dmg_info_if #(INFO_LANES) vif, virtual dmg_ctl_if ctl, dmg_lb_sets sets);
    this.vif  = vif;
    this.ctl  = ctl;
    this.sets = sets;
  endfunction

  function bit done();
    return to_send == 0 && current == null;
  endfunction

  function void ctrl_written(bit enc_en_value, longint access);
    enc_en_next.push_back(enc_en_value);
    enc_en_from.push_back(access + 1);
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      sample(now());
      @(vif.drv_cb);
      vif.drv_cb.tvalid <= next_valid;
      vif.drv_cb.tdata  <= next_data;
      vif.drv_cb.tlast  <= next_last;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void sample(longint cycle);
    bit valid = vif.tvalid === 1'b1;

    // AXI4-Stream: a waiting beat stays valid and unchanged until taken
    if (waiting && ctl.rst_n === 1'b1)
      dmg_tb_log::check(valid && vif.tdata === waiting_data && vif.tlast === waiting_last,
                        "information source changed or dropped a beat that TREADY had not taken");
    waiting = 0;
    if (ctl.rst_n !== 1'b1) begin
      if (vif.tready !== 1'b0) dmg_tb_log::fail("s_info_tready is high in reset");
      if (!in_reset) on_reset();
      in_reset = 1;
      plan(cycle);
      return;
    end
    if (in_reset) begin
      in_reset      = 0;
      release_cycle = cycle;
      if (valid)
        dmg_tb_log::check(vif.tready === 1'b1,
                          "s_info_tready is low in the first cycle after the transmitter reset");
    end
    while (enc_en_from.size() > 0 && enc_en_from[0] <= cycle) begin
      enc_en = enc_en_next.pop_front();
      void'(enc_en_from.pop_front());
    end

    // With ENC_EN low no first beat of a frame is accepted (Codec Specification 11.8)
    if (valid && !open && excess_left == 0 && !enc_en) begin
      held_cycles++;
      dmg_tb_log::check(vif.tready === 1'b0, "s_info_tready is high for a first beat while ENC_EN is 0");
    end

    if (valid && vif.tready === 1'b1) accept(cycle);
    else waiting = valid;
    waiting_data = vif.tdata;
    waiting_last = vif.tlast === 1'b1;
    plan(cycle);
  endfunction

  // A frame with its first beat accepted is lost, and the next frame starts
  // with no pause so that its first beat meets the first cycle after reset
  function void on_reset();
    sets.on_reset();
    accepted.delete();
    enc_en_next.delete();
    enc_en_from.delete();
    enc_en      = 1;
    current     = null;
    open        = 0;
    pause_left  = 0;
    excess_left = 0;
    last_errors = 0;
  endfunction

  function void accept(longint cycle);
    dmg_lb_frame frame = current;
    int          index;

    // Beats after a missing TLAST, up to the one that carries it
    if (excess_left > 0) begin
      excess_beats++;
      excess_left--;
      if (excess_left == 0) close();
      else pause_left = pause();
      return;
    end

    if (!open) begin
      frame.set          = sets.take(cycle, frame.new_set);
      frame.first_accept = cycle;
      open               = 1;
      accepted.push_back(frame);
      if (last_plan == LAST_EARLY && early_index < 0)
        early_index = pick(1, frame.info_positions() * frame.Q() - 2);
    end
    index = frame.index(position, beat);
    frame.accept_cycle[index] = cycle;
    if (position == 0 && beat == frame.Q() - 1) frame.position0_done = cycle;
    if (aimed && beat == frame.Q() - 1 && frame.sof_cycle >= 0) begin
      longint offset = cycle - frame.cutoff(position);
      if (offset >= -1 && offset <= 1) near_cutoff[offset + 1]++;
      aimed = 0;
    end

    // Early TLAST: every later beat of the frame is zero filled
    if (index == early_index) begin
      frame.last_index = index;
      frame.fill_cycle = cycle;
      if (position == 0) frame.position0_done = cycle;
      last_errors++;
      close();
      return;
    end

    // Beat Q-1 of position L-J, with TLAST or followed by excess beats
    if (position == frame.info_positions() - 1 && beat == frame.Q() - 1) begin
      if (last_plan == LAST_MISSING) begin
        frame.missing_last = 1;
        last_errors++;
        excess_left = pick(1, 6);
        pause_left  = pause();
      end else begin
        close();
      end
      return;
    end

    if (beat == frame.Q() - 1) begin
      beat = 0;
      position++;
      new_column();
    end else begin
      beat++;
    end
    pause_left = pause();
  endfunction

  function void close();
    current.sent_all = 1;
    current          = null;
    open             = 0;
    to_send--;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan of the next cycle
  // ---------------------------------------------------------------------------
  // With first_beat_at the next frame's first beat is valid from that cycle.
  // With hold no new frame is begun.
  function void plan(longint cycle);
    if (current == null && to_send > 0 && !hold) begin
      current     = new(frames++, magnitude < 0 ? pick(4, 31) : magnitude);
      all.push_back(current);
      if (last_plans.size() > 0) last_plan = last_plans.pop_front();
      else if (random_last) last_plan = last_plan_e'(pick(0, 1) == 0 ? pick(1, 2) : 0);
      else last_plan = LAST_ON_TIME;
      early_index = (last_plan == LAST_EARLY && pick(0, 3) == 0) ? 0 : -1;
      position    = 0;
      beat        = 0;
      new_column();
      if (in_reset) pause_left = 0;
      else if (pick(0, 99) < gap_zero_percent) pause_left = 0;
      else pause_left = pick(0, gap_max);
      if (first_beat_at >= 0) begin
        pause_left    = int'(first_beat_at - cycle - 1);
        first_beat_at = -1;
      end
    end

    next_data  = bit'($urandom_range(1)) ? '0 : INFO_LANES'({$urandom(), $urandom()});
    next_last  = 1'($urandom_range(1));
    next_valid = 0;
    if (current == null) return;
    if (pause_left > 0) begin
      pause_left--;
      return;
    end
    next_valid = 1;
    if (excess_left > 0) begin
      next_last = excess_left == 1;
      return;
    end
    if (aim(cycle)) begin
      next_valid = 0;
      return;
    end
    next_data = current.info[position][beat * INFO_LANES +: INFO_LANES];
    next_last = open && (current.index(position, beat) == early_index ||
                         (last_plan == LAST_ON_TIME && position == current.info_positions() - 1 &&
                          beat == current.Q() - 1));
    if (!open) next_last = early_index == 0;
  endfunction

  // Holds the last beat of an aimed position so that it is valid in the
  // cycle its cutoff plus aim_offset, once the frame's grid is known. A beat
  // already waiting for TREADY stays valid (AXI4-Stream), so a grid that
  // becomes known while it waits ends the aim for that position.
  function bit aim(longint cycle);
    longint target;
    if (!aimed || !open || current.sof_cycle < 0 || position < 2 || beat != current.Q() - 1) return 0;
    if (waiting) begin
      aimed = 0;
      aims_dropped++;
      return 0;
    end
    target = current.cutoff(position) + aim_offset;
    if (target <= cycle + 1) return 0;
    pause_left = int'(target - cycle - 2);
    return 1;
  endfunction

  function void new_column();
    for (int k = 0; k < M; k += 32) begin
      bit [31:0] bits = $urandom();
      for (int b = 0; b < 32 && k + b < M; b++) current.info[position][k + b] = bits[b];
    end
    budget = (current.set == null ? RESET_PERIOD : current.set.P) - 5;
    aimed  = 0;
    if (cutoff_percent > 0 && position >= 2 && pick(0, 99) < cutoff_percent) begin
      aimed      = 1;
      aim_offset = aims % 3 - 1;
      aims++;
    end
  endfunction

  function int pause();
    int length;
    if (late_percent > 0 && position > 0 && pick(0, 99) < late_percent)
      return pick(current.set.P, (BUFFER_BEATS / current.Q() + 2) * current.set.P);
    if (pick(0, 99) >= pause_percent || budget <= 0) return 0;
    length  = pick(1, budget);
    budget -= length;
    return length;
  endfunction
endclass
