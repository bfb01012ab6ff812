// =============================================================================
// dmg_exit_order_props.sv : in-order exit of positions at fixed latency
// =============================================================================

module dmg_exit_order_props
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Applied set and decoder enable
    input logic [W_W-1:0] set_w,
    input logic [P_W-1:0] set_p,
    input logic [L_W-1:0] set_l,
    input quarter_t       set_quarter,
    input logic           enable,

    // J and masks of the pending set, which a start of frame takes
    input logic [J_W-1:0] pending_j,
    input punct_set_t     pending_pm,

    // Line input
    input logic                   line_valid,
    input logic [LINE_USER_W-1:0] line_user,

    // Decoder output
    input logic                  m_tvalid,
    input logic [OUT_USER_W-1:0] m_tuser,
    input logic                  m_tlast
);

  // Slot records reach back to slot g - W_MAX - 2, the position leaving in slot g
  localparam int unsigned HISTORY = W_MAX + 2;
  localparam int unsigned FLIGHT_MAX = W_MAX + 2;
  localparam int unsigned NUMBER_W = $clog2(FLIGHT_MAX + 1);
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned LEFT_W = W_W;
  localparam int unsigned PHASE_W = $clog2(PHASES);

  localparam logic [BEAT_W-1:0] FIRST_BEAT = '0;

  if ((1 << NUMBER_W) <= FLIGHT_MAX) begin : g_number_check
    $error("sequence numbers must outnumber the positions in flight");
  end

  // First parity beat of a position at the Z of the set, where a tail
  // position starts
  logic [BEAT_W-1:0] tail_start;

  always_comb begin
    tail_start = BEAT_W'(parity_beat(set_quarter));
  end

  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic                tail;
    punct_t              sent;
    logic [NUMBER_W-1:0] number;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Line and output registers
  // ---------------------------------------------------------------------------
  // Both sides are seen one clock late, so every slot cycle below is that of
  // the line port in the previous clock. DEC_EN resets to 1.
  logic                  line_sof_q;
  logic                  line_enable_q;
  logic                  out_valid_q;
  logic [OUT_USER_W-1:0] out_user_q;
  logic                  out_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_sof_q    <= 1'b0;
      line_enable_q <= 1'b1;
      out_valid_q   <= 1'b0;
      out_user_q    <= '0;
      out_last_q    <= 1'b0;
    end else begin
      line_sof_q    <= line_valid && line_user[USER_SOF];
      line_enable_q <= enable;
      out_valid_q   <= m_tvalid;
      out_user_q    <= m_tuser;
      out_last_q    <= m_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot grid
  // ---------------------------------------------------------------------------
  // The grid also runs while idle, where it carries no position. It runs at
  // the P of the reset set up to the first start of frame, which takes the
  // set under proof.
  logic                 idle_q;
  logic  [ CYCLE_W-1:0] cycle_q;
  logic  [     P_W-1:0] period_q;
  logic                 busy_q;
  logic  [   POS_W-1:0] position_q;
  logic  [  LEFT_W-1:0] left_q;
  logic  [NUMBER_W-1:0] accepted_q;
  logic  [     J_W-1:0] frame_j_q;
  punct_set_t           frame_pm_q;
  slot_t [ HISTORY-1:0] history_q;

  logic                 realign;
  logic  [ CYCLE_W-1:0] cycle;
  logic                 grid_start;
  logic                 accept;
  logic                 busy;
  logic  [   POS_W-1:0] position;
  logic                 slot_end;
  logic                 position_last;
  logic  [     J_W-1:0] frame_j;
  punct_set_t           frame_pm;
  logic  [     L_W-1:0] first_tail;
  slot_t                current;

  always_comb begin
    realign        = idle_q && line_enable_q && line_sof_q;
    cycle          = realign ? '0 : cycle_q;
    grid_start     = !idle_q && line_enable_q && line_sof_q && (cycle_q == '0) && !busy_q;
    accept         = realign || grid_start;
    busy           = accept || busy_q;
    position       = accept ? '0 : position_q;
    slot_end       = cycle == (accept ? set_p : period_q) - P_W'(1);
    position_last  = busy && (position == set_l - L_W'(1));
    frame_j        = accept ? pending_j : frame_j_q;
    frame_pm       = accept ? pending_pm : frame_pm_q;
    first_tail     = set_l - L_W'(tails(frame_j));

    current.valid  = busy;
    current.first  = busy && (position == '0);
    current.last   = position_last;
    current.tail   = busy && (position >= first_tail);
    current.sent   = busy ? sent_parity(frame_pm[position[PHASE_W-1:0]], set_quarter) : '0;
    current.number = accepted_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= 1'b1;
      cycle_q    <= '0;
      period_q   <= CFG_RESET.p;
      busy_q     <= 1'b0;
      position_q <= '0;
      left_q     <= '0;
      accepted_q <= '0;
      frame_j_q  <= CFG_RESET.j;
      frame_pm_q <= CFG_RESET.pm;
      for (int d = 0; d < HISTORY; d++) begin
        history_q[d] <= '0;
      end
    end else begin
      cycle_q <= slot_end ? '0 : cycle + CYCLE_W'(1);

      if (realign) begin
        idle_q <= 1'b0;
      end

      if (accept) begin
        period_q   <= set_p;
        busy_q     <= 1'b1;
        position_q <= '0;
        left_q     <= '0;
        frame_j_q  <= pending_j;
        frame_pm_q <= pending_pm;
      end

      if (slot_end) begin
        busy_q       <= busy && !position_last;
        position_q   <= position + POS_W'(1);
        history_q[0] <= current;
        for (int d = 1; d < HISTORY; d++) begin
          history_q[d] <= history_q[d-1];
        end
        if (busy) begin
          accepted_q <= accepted_q + NUMBER_W'(1);
        end

        // Idle at cycle 0 of slot g_last + W + 3 unless a frame has started
        if (position_last) begin
          left_q <= set_w + LEFT_W'(2);
        end else if (left_q == LEFT_W'(1)) begin
          left_q <= '0;
          idle_q <= 1'b1;
          for (int d = 0; d < HISTORY; d++) begin
            history_q[d] <= '0;
          end
        end else if (left_q != '0) begin
          left_q <= left_q - LEFT_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beats due in this cycle
  // ---------------------------------------------------------------------------
  // Position g - W - 2 leaves in slot g, (W + 2) * P cycles after its slot.
  // Its 2Q information beats and then its sent parity beats leave back to
  // back from cycle 0, from cycle 2Q for a tail position.
  slot_t               due;
  logic  [CYCLE_W-1:0] line_count;
  logic  [ BEAT_W-1:0] last_beat;
  logic  [ BEAT_W-1:0] beat;
  logic               beat_due;
  logic               first_due;
  logic               sof_due;
  logic               last_due;

  always_comb begin
    due = '0;
    for (int d = 0; d < HISTORY; d++) begin
      if (set_w + W_W'(1) == W_W'(d)) begin
        due = history_q[d];
      end
    end

    line_count = slot_beats(due.sent, set_quarter);
    last_beat  = BEAT_W'(line_count - CYCLE_W'(1));
    beat      = cycle[BEAT_W-1:0];
    beat_due  = due.valid && (cycle < line_count) && (!due.tail || (beat >= tail_start));
    first_due = beat_due && (beat == (due.tail ? tail_start : FIRST_BEAT));
    sof_due   = first_due && due.first;
    last_due  = beat_due && due.last && (beat == last_beat);
  end

  // ---------------------------------------------------------------------------
  // Positions seen at the output
  // ---------------------------------------------------------------------------
  // A position is 2Q + n_s beats, or n_s with TAIL set, where n_s is the
  // count of sent parity beats of the position due
  logic [  BEAT_W-1:0] out_beat_q;
  logic [NUMBER_W-1:0] emitted_q;
  logic [  BEAT_W-1:0] last_tail;
  logic                out_first;
  logic                out_end;

  always_comb begin
    last_tail = BEAT_W'(sent_count(due.sent) - SENT_W'(1));
    out_first = out_valid_q && (out_beat_q == '0);
    out_end   = out_valid_q && (out_beat_q == (out_user_q[OUT_TAIL] ? last_tail : last_beat));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
      emitted_q  <= '0;
    end else begin
      if (out_valid_q) begin
        out_beat_q <= out_end ? '0 : out_beat_q + BEAT_W'(1);
      end
      if (out_first) begin
        emitted_q <= emitted_q + NUMBER_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [NUMBER_W-1:0] in_flight;
  logic                order_ok;
  logic                user_ok;
  logic                drained_ok;

  always_comb begin
    in_flight  = accepted_q - emitted_q;
    order_ok   = emitted_q == due.number;
    user_ok    = (out_user_q[OUT_SOF] == sof_due) && (out_user_q[OUT_TAIL] == due.tail);
    drained_ok = in_flight == '0;
  end

`ifdef FORMAL
  always_comb begin
    if (!rst_n) begin
      a_quiet_in_reset : assert (!m_tvalid && !m_tlast);
    end else begin
      a_beat_due : assert (out_valid_q == beat_due);
      a_last_due : assert (out_last_q == last_due);
      a_first_beat_due : assert (out_first == first_due);
      if (out_valid_q) begin
        a_user_due : assert (user_ok);
      end
      if (out_first) begin
        a_exit_order : assert (order_ok);
      end
      if (idle_q) begin
        a_drained : assert (drained_ok);
      end
      a_in_flight : assert (in_flight <= NUMBER_W'(FLIGHT_MAX));
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid && !m_tlast)
  else $error("output valid or TLAST in reset");

  a_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q == beat_due)
  else $error("output valid %0b, %0b due at slot cycle %0d", out_valid_q, beat_due, cycle);

  a_last_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_last_q == last_due)
  else $error("output TLAST %0b, %0b due", out_last_q, last_due);

  a_first_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_first == first_due)
  else $error("first beat of a position at slot cycle %0d, due %0b", cycle, first_due);

  a_user_due :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q |-> user_ok)
  else $error("output TUSER %b, SOF %0b TAIL %0b due", out_user_q, sof_due, due.tail);

  a_exit_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_first |-> order_ok)
  else $error("position %0d emitted where position %0d is due", emitted_q, due.number);

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> drained_ok)
  else $error("idle with %0d positions not emitted", in_flight);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= NUMBER_W'(FLIGHT_MAX))
  else $error("%0d positions in flight", in_flight);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
