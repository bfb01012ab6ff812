// =============================================================================
// dmg_encoder_props.sv : encoder beat order and coded grid
// =============================================================================

module dmg_encoder_props
  import dmg_pkg::*;
#(
    parameter int unsigned SET_P = 20,
    parameter int unsigned SET_L = 16
) (
    input logic clk,
    input logic rst_n,

    // Information input
    input logic              s_info_tvalid,
    input logic              s_info_tready,
    input logic [INFO_W-1:0] s_info_tdata,
    input logic              s_info_tlast,

    // J, Z and masks of the pending set, which a frame takes at its first beat
    input logic [J_W-1:0] pending_j,
    input quarter_t       pending_quarter,
    input punct_set_t     pending_pm,

    // Choice of the tracked beat, read when a frame's first beat is accepted
    input logic              track,
    input logic [ POS_W-1:0] track_pos,
    input logic [       1:0] track_beat,

    // Coded output
    input logic                   m_coded_tvalid,
    input logic [    CODED_W-1:0] m_coded_tdata,
    input logic [LINE_USER_W-1:0] m_coded_tuser,
    input logic                   m_coded_tlast
);

  localparam int unsigned FRAME_W = 2;
  localparam int unsigned FRAMES = 1 << FRAME_W;
  localparam int unsigned BEAT_W = $clog2(HD_BEATS);
  localparam int unsigned SLOT_W = $clog2(RESET_GAP + 1);
  localparam int unsigned CUTOFF_LEAD = 2;
  localparam int unsigned HALVES = INFO_W / CODED_W;
  localparam int unsigned PHASE_W = $clog2(PHASES);

  // The age of a tracked beat reaches past the whole slot before the one
  // that sends it, at the larger of the two periods the grid runs
  localparam int unsigned PERIOD_MAX = (SET_P > int'(CFG_RESET.p)) ? SET_P : int'(CFG_RESET.p);
  localparam int unsigned AGE_W = $clog2(CUTOFF_LEAD + PERIOD_MAX + BEATS / 2 + 1);

  if ((HALVES != 2) || (HD_BEATS * HALVES != TAIL_BEAT)) begin : g_width_check
    $error("an information beat must fill two coded beats");
  end

  // Every frame takes the same set, so only the first frame after reset can
  // change W or P, and for it the change gap of CHANGE_GAP slots after slot
  // -1 lies inside the reset gap.
  if (CHANGE_GAP - 1 > RESET_GAP) begin : g_gap_check
    $error("the change gap must lie inside the reset gap");
  end

  // Beats of a position at the Z of its frame: Q information beats, and
  // 2Q + n_s coded beats, of which a tail position sends the n_s from cycle
  // 2Q
  function automatic logic [BEAT_W-1:0] last_info_beat(input quarter_t quarter);
    return BEAT_W'(quarter);
  endfunction

  function automatic logic [CYCLE_W-1:0] first_tail_beat(input quarter_t quarter);
    return CYCLE_W'(2 * (int'(quarter) + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder grid
  // ---------------------------------------------------------------------------
  // The cutoff of slot s is cycle P_E - 2 of slot s - 2.
  logic [CYCLE_W-1:0] cycle_q;
  logic [CYCLE_W-1:0] period_q;
  logic [CYCLE_W-1:0] period_before_q;
  logic [ SLOT_W-1:0] slot_q;
  logic               slot_end;
  logic               cutoff;

  always_comb begin
    slot_end = (cycle_q == period_q - CYCLE_W'(1));
    cutoff   = (cycle_q == period_q - CYCLE_W'(CUTOFF_LEAD));
  end

  // ---------------------------------------------------------------------------
  // Information beat numbers
  // ---------------------------------------------------------------------------
  // J and Z of each frame by frame number, and the last information position
  // L - J and last beat Q - 1 of the frame on the input
  logic     [ FRAMES-1:0][J_W-1:0] frame_j_q;
  quarter_t [ FRAMES-1:0]          frame_quarter_q;
  punct_set_t [FRAMES-1:0]         frame_pm_q;
  logic     [  POS_W-1:0]          in_info_last;
  logic     [  POS_W-1:0]          pending_info_last;
  logic     [ BEAT_W-1:0]          in_last_beat;

  logic [FRAME_W-1:0] in_frame_q;
  logic [  POS_W-1:0] in_pos_q;
  logic [ BEAT_W-1:0] in_beat_q;
  logic               dropping_q;
  logic               accept;
  logic               numbered;
  logic               last_beat_due;
  logic               frame_end;
  logic [FRAME_W-1:0] in_frame_next;
  logic [  POS_W-1:0] in_pos_next;

  always_comb begin
    in_info_last      = POS_W'(SET_L) - POS_W'(frame_j_q[in_frame_q]);
    pending_info_last = POS_W'(SET_L) - POS_W'(pending_j);

    // A first beat takes the Z of the pending set
    if ((in_pos_q == '0) && (in_beat_q == '0)) begin
      in_last_beat = last_info_beat(pending_quarter);
    end else begin
      in_last_beat = last_info_beat(frame_quarter_q[in_frame_q]);
    end

    accept        = s_info_tvalid && s_info_tready;
    numbered      = accept && !dropping_q;
    last_beat_due = (in_pos_q == in_info_last) && (in_beat_q == in_last_beat);
    frame_end     = numbered && (s_info_tlast || last_beat_due);

    in_frame_next = in_frame_q;
    in_pos_next   = in_pos_q;
    if (frame_end) begin
      in_frame_next = in_frame_q + FRAME_W'(1);
      in_pos_next   = '0;
    end else if (numbered && (in_beat_q == in_last_beat)) begin
      in_pos_next = in_pos_q + POS_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      in_pos_q   <= '0;
      in_beat_q  <= '0;
      dropping_q <= 1'b0;
      frame_j_q  <= {FRAMES{CFG_RESET.j}};
      frame_quarter_q <= {FRAMES{last_quarter(CFG_RESET.z)}};
      frame_pm_q <= {FRAMES{CFG_RESET.pm}};
    end else begin
      if (numbered && (in_pos_q == '0) && (in_beat_q == '0)) begin
        frame_j_q[in_frame_q]       <= pending_j;
        frame_quarter_q[in_frame_q] <= pending_quarter;
        frame_pm_q[in_frame_q]      <= pending_pm;
      end
      in_frame_q <= in_frame_next;
      in_pos_q   <= in_pos_next;
      if (frame_end) begin
        in_beat_q  <= '0;
        dropping_q <= !s_info_tlast;
      end else if (numbered) begin
        in_beat_q <= (in_beat_q == in_last_beat) ? '0 : in_beat_q + BEAT_W'(1);
      end else if (accept && s_info_tlast) begin
        dropping_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame starts
  // ---------------------------------------------------------------------------
  // Frame started_q is the next to start. Its position 0 is present once its
  // input has ended or moved past position 0, counting the beat of this clock.
  // A start decided at the cutoff waits in start_q to the end of that slot,
  // then in start_next_q through the slot before its own.
  logic [FRAME_W-1:0] started_q;
  logic               start_q;
  logic [FRAME_W-1:0] start_frame_q;
  logic               start_next_q;
  logic [FRAME_W-1:0] start_next_frame_q;
  logic               holds_q;
  logic [  POS_W-1:0] out_pos_q;
  logic [FRAME_W-1:0] out_frame_q;
  logic               next_free;
  logic               first_present;
  logic               start_now;

  always_comb begin
    next_free     = !start_next_q && (!holds_q || (out_pos_q >= POS_W'(SET_L - 2)));
    first_present = (in_frame_next == started_q + FRAME_W'(1)) ||
                    ((in_frame_next == started_q) && (in_pos_next != '0));
    start_now     = cutoff && next_free && first_present &&
                    ((SLOT_W + 1)'(slot_q) + (SLOT_W + 1)'(2) >= (SLOT_W + 1)'(RESET_GAP));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q            <= '0;
      period_q           <= CFG_RESET.p;
      period_before_q    <= CFG_RESET.p;
      slot_q             <= '0;
      started_q          <= '0;
      start_q            <= 1'b0;
      start_frame_q      <= '0;
      start_next_q       <= 1'b0;
      start_next_frame_q <= '0;
      holds_q            <= 1'b0;
      out_pos_q     <= '0;
      out_frame_q   <= '0;
    end else begin
      cycle_q <= slot_end ? '0 : cycle_q + CYCLE_W'(1);

      if (start_now) begin
        started_q     <= started_q + FRAME_W'(1);
        start_q       <= 1'b1;
        start_frame_q <= started_q;
      end

      if (slot_end) begin
        if (slot_q != SLOT_W'(RESET_GAP)) begin
          slot_q <= slot_q + SLOT_W'(1);
        end
        start_q            <= 1'b0;
        start_next_q       <= start_q;
        start_next_frame_q <= start_frame_q;
        period_before_q    <= period_q;
        if (start_next_q) begin
          period_q    <= P_W'(SET_P);
          holds_q     <= 1'b1;
          out_pos_q   <= '0;
          out_frame_q <= start_next_frame_q;
        end else if (holds_q && (out_pos_q != POS_W'(SET_L - 1))) begin
          out_pos_q <= out_pos_q + POS_W'(1);
        end else begin
          holds_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coded beats due
  // ---------------------------------------------------------------------------
  logic             beat_due;
  logic             first_due;
  logic             last_due;
  logic [  POS_W-1:0] out_info_last;
  quarter_t           out_quarter;
  punct_t             out_sent;
  logic [CYCLE_W-1:0] out_beats;

  // The mask of a position is that of its phase t mod 4
  always_comb begin
    out_info_last = POS_W'(SET_L) - POS_W'(frame_j_q[out_frame_q]);
    out_quarter = frame_quarter_q[out_frame_q];
    out_sent = sent_parity(frame_pm_q[out_frame_q][out_pos_q[PHASE_W-1:0]], out_quarter);
    out_beats = slot_beats(out_sent, out_quarter);
    beat_due = holds_q && (cycle_q < out_beats) &&
               ((out_pos_q <= out_info_last) || (cycle_q >= first_tail_beat(out_quarter)));
    first_due = holds_q && (out_pos_q == '0) && (cycle_q == '0);
    last_due = holds_q && (out_pos_q == POS_W'(SET_L - 1)) &&
               (cycle_q == out_beats - CYCLE_W'(1));
  end

  // ---------------------------------------------------------------------------
  // Tracked beat
  // ---------------------------------------------------------------------------
  // The place (t_pos_q, t_beat_q) of one frame holds either the beat
  // accepted there, with its age in cycles, or a zero fill after an early
  // TLAST.
  logic                  armed_q;
  logic                  seen_q;
  // Zero fills code as zero like late beats, and the testbench counts them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  filled_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   FRAME_W-1:0] t_frame_q;
  logic [     POS_W-1:0] t_pos_q;
  logic [    BEAT_W-1:0] t_beat_q;
  logic [    INFO_W-1:0] t_data_q;
  logic [     AGE_W-1:0] t_age_q;
  logic                  arm;
  logic                  in_tracked;
  logic                  at_place;
  logic                  before_place;
  logic                  check;
  logic                  on_time;
  logic [   CODED_W-1:0] expected;

  always_comb begin
    arm = !armed_q && numbered && (in_pos_q == '0) && (in_beat_q == '0) && track &&
          (track_pos <= pending_info_last) && (track_beat <= last_info_beat(pending_quarter));
    in_tracked   = armed_q && numbered && (in_frame_q == t_frame_q);
    at_place     = in_tracked && ({in_pos_q, in_beat_q} == {t_pos_q, t_beat_q});
    before_place = in_tracked && ({in_pos_q, in_beat_q} < {t_pos_q, t_beat_q});

    check = armed_q && holds_q && (out_frame_q == t_frame_q) && (out_pos_q == t_pos_q) &&
            (cycle_q[CYCLE_W-1:1] == (CYCLE_W - 1)'(t_beat_q));

    // The cutoff of the slot was CUTOFF_LEAD cycles and the whole slot before
    // it ahead of its cycle 0. A zero fill and a late beat are both coded as
    // zero.
    on_time  = seen_q &&
               (t_age_q >= AGE_W'(cycle_q) + AGE_W'(CUTOFF_LEAD) + AGE_W'(period_before_q));
    expected = on_time ? t_data_q[cycle_q[0]*CODED_W+:CODED_W] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q   <= 1'b0;
      seen_q    <= 1'b0;
      filled_q  <= 1'b0;
      t_frame_q <= '0;
      t_pos_q   <= '0;
      t_beat_q  <= '0;
      t_data_q  <= '0;
      t_age_q   <= '0;
    end else begin
      if (seen_q && (t_age_q != '1)) begin
        t_age_q <= t_age_q + AGE_W'(1);
      end

      if (arm) begin
        armed_q   <= 1'b1;
        t_frame_q <= in_frame_q;
        t_pos_q   <= track_pos;
        t_beat_q  <= track_beat;
        seen_q    <= (track_pos == '0) && (track_beat == '0);
        filled_q  <= frame_end && s_info_tlast && ((track_pos != '0) || (track_beat != '0));
        t_data_q  <= s_info_tdata;
        t_age_q   <= AGE_W'(1);
      end else if (check && cycle_q[0]) begin
        armed_q <= 1'b0;
      end else begin
        if (at_place) begin
          seen_q   <= 1'b1;
          t_data_q <= s_info_tdata;
          t_age_q  <= AGE_W'(1);
        end
        if (before_place && frame_end && s_info_tlast) begin
          filled_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic idle_zero;

  always_comb begin
    idle_zero = m_coded_tvalid || ((m_coded_tdata == '0) && (m_coded_tuser == '0));
  end

`ifdef FORMAL
  always_comb begin
    if (!rst_n) begin
      a_enc_quiet_in_reset : assert (!m_coded_tvalid && !s_info_tready);
    end else begin
      a_coded_due : assert (m_coded_tvalid == beat_due);
      a_coded_first : assert (m_coded_tuser[USER_SOF] == first_due);
      a_coded_new_set : assert (m_coded_tuser[USER_NEWSET] == first_due);
      a_coded_last : assert (m_coded_tlast == last_due);
      a_coded_idle_zero : assert (idle_zero);
      if (check) begin
        a_tracked_beat : assert (m_coded_tdata == expected);
      end
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_enc_quiet_in_reset :
  assert property (@(posedge clk) rst_n || (!m_coded_tvalid && !s_info_tready))
  else $error("coded valid or information TREADY in reset");

  a_coded_due :
  assert property (@(posedge clk) disable iff (!rst_n) m_coded_tvalid == beat_due)
  else
    $error(
        "coded valid %0b, %0b due at encoder cycle %0d",
        $sampled(m_coded_tvalid),
        $sampled(beat_due),
        $sampled(cycle_q)
    );

  a_coded_first :
  assert property (@(posedge clk) disable iff (!rst_n) m_coded_tuser[USER_SOF] == first_due)
  else $error("coded start of frame %0b, %0b due", $sampled(m_coded_tuser[USER_SOF]), $sampled(first_due));

  a_coded_new_set :
  assert property (@(posedge clk) disable iff (!rst_n) m_coded_tuser[USER_NEWSET] == first_due)
  else $error("coded new set %0b, %0b due", $sampled(m_coded_tuser[USER_NEWSET]), $sampled(first_due));

  a_coded_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_coded_tlast == last_due)
  else $error("coded TLAST %0b, %0b due", $sampled(m_coded_tlast), $sampled(last_due));

  a_coded_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) idle_zero)
  else $error("coded TDATA or TUSER not zero while TVALID is low");

  a_tracked_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !check || (m_coded_tdata == expected))
  else
    $error(
        "coded beat %0d of position %0d is %0h, expected %0h",
        $sampled(cycle_q),
        $sampled(t_pos_q),
        $sampled(m_coded_tdata),
        $sampled(expected)
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
