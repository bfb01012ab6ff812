// =============================================================================
// dmg_lb_source.svh : information source with pauses, under backpressure
// =============================================================================

// Pauses inside a frame are kept within P - 5 cycles per position, so that
// the encoder never finds a beat missing at a cutoff and every coded frame
// carries exactly the information that was sent (Codec Specification 11.3
// and 11.6). Pauses between frames have no limit.
class dmg_lb_source;
  virtual dmg_info_if #(INFO_LANES) vif;
  virtual dmg_ctl_if                ctl;
  dmg_lb_sets                       sets;

  // Plan
  int                               to_send;
  int                               gap_max;
  int                               gap_zero_percent = 30;
  int                               pause_percent    = 25;
  int                               magnitude        = -1;

  // Frames whose first beat was accepted, in order, for the coded monitor
  dmg_lb_frame                      accepted[$];
  dmg_lb_frame                      all[$];
  int                               frames;

  // Running frame
  dmg_lb_frame                      current;
  bit                               open;
  int                               position;
  int                               beat;
  int                               pause_left;
  int                               budget;
  bit                               in_reset = 1;
  longint                           release_cycle = -1;

  // Values for the next cycle
  bit                               next_valid;
  bit [INFO_LANES-1:0]              next_data;
  bit                               next_last;

  function new(virtual dmg_info_if #(INFO_LANES) vif, virtual dmg_ctl_if ctl, dmg_lb_sets sets);
    this.vif  = vif;
    this.ctl  = ctl;
    this.sets = sets;
  endfunction

  function bit done();
    return to_send == 0 && current == null;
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

    if (ctl.rst_n !== 1'b1) begin
      if (vif.tready !== 1'b0) dmg_tb_log::fail("s_info_tready is high in reset");
      if (!in_reset) on_reset();
      in_reset = 1;
      plan();
      return;
    end
    if (in_reset) begin
      in_reset      = 0;
      release_cycle = cycle;
      if (valid)
        dmg_tb_log::check(vif.tready === 1'b1,
                          "s_info_tready is low in the first cycle after the transmitter reset");
    end

    if (valid && vif.tready === 1'b1) accept(cycle);
    plan();
  endfunction

  // A frame with its first beat accepted is lost, and the next frame starts
  // with no pause so that its first beat meets the first cycle after reset
  function void on_reset();
    sets.on_reset();
    accepted.delete();
    current    = null;
    open       = 0;
    pause_left = 0;
  endfunction

  function void accept(longint cycle);
    dmg_lb_frame frame = current;
    int          L;

    if (!open) begin
      frame.set          = sets.take(cycle, frame.new_set);
      frame.first_accept = cycle;
      open               = 1;
      accepted.push_back(frame);
    end
    L = frame.L();
    if (position == 0 && beat == INFO_BEATS - 1) frame.position0_done = cycle;

    if (position == L - 4 && beat == INFO_BEATS - 1) begin
      frame.sent_all = 1;
      current        = null;
      open           = 0;
      to_send--;
      return;
    end
    if (beat == INFO_BEATS - 1) begin
      beat = 0;
      position++;
      new_column();
    end else begin
      beat++;
    end
    pause_left = pause();
  endfunction

  // ---------------------------------------------------------------------------
  // Plan of the next cycle
  // ---------------------------------------------------------------------------
  function void plan();
    if (current == null && to_send > 0) begin
      current  = new(frames++, magnitude < 0 ? pick(4, 31) : magnitude);
      all.push_back(current);
      position = 0;
      beat     = 0;
      new_column();
      if (in_reset) pause_left = 0;
      else if (pick(0, 99) < gap_zero_percent) pause_left = 0;
      else pause_left = pick(0, gap_max);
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
    next_data  = current.info[position][beat * INFO_LANES +: INFO_LANES];
    next_last  = open && position == current.L() - 4 && beat == INFO_BEATS - 1;
  endfunction

  function void new_column();
    for (int k = 0; k < M; k += 32) begin
      bit [31:0] bits = $urandom();
      for (int b = 0; b < 32 && k + b < M; b++) current.info[position][k + b] = bits[b];
    end
    budget = (current.set == null ? RESET_PERIOD : current.set.P) - 5;
  endfunction

  function int pause();
    int length;
    if (pick(0, 99) >= pause_percent || budget <= 0) return 0;
    length  = pick(1, budget);
    budget -= length;
    return length;
  endfunction
endclass
