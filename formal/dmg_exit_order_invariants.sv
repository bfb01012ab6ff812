// =============================================================================
// dmg_exit_order_invariants.sv : induction invariants of the exit order proof
// =============================================================================

// Names of the design and of the model are reached by upward reference from
// the proof harness.
module dmg_exit_order_invariants
  import dmg_pkg::*;
#(
    parameter int unsigned SET_W = 4,
    parameter int unsigned SET_P = 16,
    parameter int unsigned SET_L = 16,
    parameter int unsigned SET_Z = M
) (
    input logic clk,
    input logic rst_n,

    // DEC_EN as the slotter sees it
    input logic enable_q
);

  localparam int unsigned HISTORY = W_MAX + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned SEND_START = SET_P - 2;
  localparam int unsigned FIRST_TAIL = 8 * SET_Z / M;
  localparam int unsigned PHASE_W = $clog2(PHASES);
  // Sequence numbers of the model, as wide as its own
  localparam int unsigned NUMBER_W = $clog2(W_MAX + 3);
  localparam int unsigned CHECKS = 13;
  localparam quarter_t SET_QUARTER = QUARTER_W'(4 * SET_Z / M - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic tail;
    quarter_t quarter;
    punct_t sent;
  } flags_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flags_t flags_of_tag(input slot_tag_t tag);
    return '{
        valid: tag.valid,
        first: tag.first,
        last: tag.last,
        tail: tag.tail,
        quarter: tag.quarter,
        sent: tag.sent
    };
  endfunction

  function automatic flags_t flags_of_exit(input exit_req_t req);
    return '{
        valid: req.valid,
        first: req.first,
        last: req.last,
        tail: req.tail,
        quarter: req.quarter,
        sent: req.sent
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cycles of a slot up to the end of its beats, 2Q + n_s
  function automatic logic [CYCLE_W-1:0] beats_of(input flags_t flags);
    return slot_beats(flags.sent, SET_QUARTER);
  endfunction

  // Sent parity beats that a fitting mask leaves, at least one, none at or
  // above 2Q, and a slot that holds them
  function automatic logic sent_fits(input punct_t sent);
    return (sent != '0) && ((sent & ~sent_parity('0, SET_QUARTER)) == '0) &&
           (slot_beats(sent, SET_QUARTER) <= CYCLE_W'(SET_P));
  endfunction

  function automatic logic masks_fit(input punct_set_t pm);
    logic result;

    result = 1'b1;
    for (int q = 0; q < PHASES; q++) begin
      result = result && sent_fits(sent_parity(pm[q], SET_QUARTER));
    end
    return result;
  endfunction

  // Flags agree, and the others only matter for a valid record
  function automatic logic same(input flags_t seen, input flags_t expected);
    return (seen.valid == expected.valid) && (!expected.valid || (seen == expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Model records
  // ---------------------------------------------------------------------------
  logic   [CYCLE_W-1:0] cycle;
  logic   [CYCLE_W-1:0] grid_cycle;
  logic                 idle;
  flags_t [  HISTORY:0] record;
  flags_t               held;
  flags_t               leaving;

  always_comb begin
    cycle = g_exit_order.u_exit_order_props.cycle_q;
    grid_cycle = g_exit_order.u_exit_order_props.cycle;
    idle  = g_exit_order.u_exit_order_props.idle_q;
    for (int d = 0; d <= HISTORY; d++) begin
      record[d].valid = g_exit_order.u_exit_order_props.history_q[d].valid;
      record[d].first = g_exit_order.u_exit_order_props.history_q[d].first;
      record[d].last  = g_exit_order.u_exit_order_props.history_q[d].last;
      record[d].tail  = g_exit_order.u_exit_order_props.history_q[d].tail;
      record[d].quarter = SET_QUARTER;
      record[d].sent  = g_exit_order.u_exit_order_props.history_q[d].sent;
    end

    // Captured in this slot, and leaving in this slot
    held    = record[SET_W];
    leaving = record[SET_W+1];
  end

  // ---------------------------------------------------------------------------
  // Slotter
  // ---------------------------------------------------------------------------
  logic [CHECKS-1:0] ok;

  always_comb begin
    logic                 busy;
    logic [    POS_W-1:0] position;
    logic [(L_W + 1)-1:0] reach;
    logic [      J_W-1:0] frame_j;
    logic [      J_W-1:0] applied_j;
    logic [  CYCLE_W-1:0] period;
    punct_set_t           frame_pm;

    busy = g_exit_order.u_exit_order_props.busy_q;
    position = g_exit_order.u_exit_order_props.position_q;
    frame_j = g_exit_order.u_exit_order_props.frame_j;
    applied_j = g_exit_order.u_exit_order_props.frame_j_q;
    period = CYCLE_W'(g_exit_order.u_exit_order_props.period_q);
    frame_pm = g_exit_order.u_exit_order_props.frame_pm_q;
    reach = (L_W + 1)'(position) + (L_W + 1)'(tails(frame_j));

    // The grid registers of the slotter already hold a realign
    // The grid wraps at the applied P, the reset P up to the first take
    ok[0] = (u_core.u_slotter.realign_q == g_exit_order.u_exit_order_props.realign) &&
            (u_core.u_slotter.cycle_q == grid_cycle) &&
            (u_core.u_slotter.first_q == (grid_cycle == '0)) &&
            (u_core.u_slotter.last_q == (grid_cycle == period - CYCLE_W'(1))) &&
            (cycle < period) && (u_core.u_code_table.applied_q.p == period) &&
            ((period == CYCLE_W'(SET_P)) || (period == CYCLE_W'(CFG_RESET.p))) &&
            ((period == CYCLE_W'(SET_P)) || idle);

    ok[1] = (u_core.u_slotter.idle_q == idle) && !u_core.u_slotter.wait_q &&
            (u_core.u_slotter.left_q == g_exit_order.u_exit_order_props.left_q) &&
            (g_exit_order.u_exit_order_props.left_q <= W_W'(SET_W + 2)) &&
            (!idle || ((g_exit_order.u_exit_order_props.left_q == '0) && !busy)) &&
            ((g_exit_order.u_exit_order_props.left_q == '0) || !busy);

    ok[2] = (g_exit_order.u_exit_order_props.line_sof_q ==
             (u_core.u_slotter.in_valid_q && u_core.u_slotter.in_user_q[USER_SOF])) &&
            (g_exit_order.u_exit_order_props.line_enable_q == enable_q);

    ok[3] = (u_core.u_slotter.slot_valid_q == busy) && (u_core.u_slotter.pos_q == position) &&
            (busy || !u_core.u_slotter.slot_first_q) &&
            (!busy || ((position < POS_W'(SET_L)) &&
                       (u_core.u_slotter.slot_first_q == (position == '0)) &&
                       (u_core.u_slotter.slot_last_q == (position == POS_W'(SET_L - 1))) &&
                       (u_core.u_slotter.slot_tail_q == (reach >= (L_W + 1)'(SET_L))) &&
                       (u_core.u_slotter.slot_sent_q ==
                        sent_parity(frame_pm[position[PHASE_W-1:0]], SET_QUARTER))));

    ok[4] = idle || ((u_core.u_code_table.applied_q.w == W_W'(SET_W)) &&
                     (u_core.u_code_table.applied_q.l == L_W'(SET_L)) &&
                     (u_core.u_slotter.frame_l_q == L_W'(SET_L)) &&
                     (u_core.u_slotter.frame_quarter_q == SET_QUARTER) &&
                     (u_core.u_code_table.applied_q.j == applied_j) &&
                     (u_core.u_code_table.applied_q.pm == frame_pm) &&
                     (u_core.u_slotter.frame_pm_q == frame_pm) && masks_fit(frame_pm) &&
                     (u_core.u_slotter.frame_tail_q == L_W'(SET_L) - L_W'(tails(applied_j))) &&
                     ((applied_j == J_W'(J_MIN)) || (applied_j == J_W'(J_MAX))));

    ok[5] = same(flags_of_tag(u_core.u_slotter.tag_q), record[0]);
  end

  // After the last position of a frame the slots behind it stay empty, and an
  // idle decoder holds no position
  always_comb begin
    logic [W_W-1:0] left;

    left  = g_exit_order.u_exit_order_props.left_q;
    ok[6] = idle || g_exit_order.u_exit_order_props.busy_q || (left != '0);
    for (int d = 0; d <= HISTORY; d++) begin
      if (idle && record[d].valid) begin
        ok[6] = 1'b0;
      end
      if (record[d].valid && !sent_fits(record[d].sent)) begin
        ok[6] = 1'b0;
      end
    end
    for (int d = 0; d <= SET_W + 1; d++) begin
      if ((left != '0) && (d + int'(left) <= SET_W + 1) && record[d].valid) begin
        ok[6] = 1'b0;
      end
      if ((left != '0) && (d + int'(left) == SET_W + 2) &&
          !(record[d].valid && record[d].last)) begin
        ok[6] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  // The sequencer takes the tag of a slot at cycle 0 of the next, and clears
  // its history in the clock after the decoder turns idle.
  always_comb begin
    ok[7] = 1'b1;
    for (int d = 0; d < HISTORY; d++) begin
      flags_t seen;

      seen = flags_of_tag(u_core.u_sequencer.history_q[d]);
      if (!idle) begin
        if (!same(seen, (cycle == '0) ? record[d+1] : record[d])) begin
          ok[7] = 1'b0;
        end
      end else if (((cycle != '0) || (d <= SET_W)) && seen.valid) begin
        ok[7] = 1'b0;
      end
    end

    ok[8] = same(flags_of_exit(u_core.u_sequencer.exit_q),
                 (cycle == CYCLE_W'(CAPTURE_X)) ? held : flags_t'('0));
  end

  // ---------------------------------------------------------------------------
  // Exit unit
  // ---------------------------------------------------------------------------
  // A record is captured at cycle X, armed at P - 3 and sent from P - 2 to
  // cycle 2Q + n_s - 3 of the next slot.
  always_comb begin
    logic                read_buffer;
    logic                pending;
    logic                window;
    flags_t              sending;
    logic   [BEAT_W-1:0] beat;
    logic                active;

    read_buffer = u_core.u_exit.rd_ptr_q;
    pending     = (cycle > CYCLE_W'(CAPTURE_X)) && (cycle <= CYCLE_W'(SET_P - 3)) && held.valid;
    window      = (cycle >= CYCLE_W'(SEND_START)) || (cycle + CYCLE_W'(3) <= beats_of(leaving));
    sending     = (cycle >= CYCLE_W'(SEND_START)) ? held : leaving;
    active      = window && sending.valid;
    if (cycle >= CYCLE_W'(SEND_START)) begin
      beat = BEAT_W'(cycle - CYCLE_W'(SEND_START));
    end else begin
      beat = BEAT_W'(cycle + CYCLE_W'(2));
    end

    ok[9] = (u_core.u_exit.u_syndrome.wr_ptr_q == (read_buffer ^ pending)) &&
            (u_core.u_exit.u_syndrome.full_q[read_buffer] == pending) &&
            (!pending || same(flags_of_exit(u_core.u_exit.u_syndrome.meta_q[read_buffer]), held));

    ok[10] = (u_core.u_exit.send_active_q == active) &&
             (u_core.u_exit.u_syndrome.full_q[!read_buffer] == active);
    if (active) begin
      ok[10] = ok[10] && (u_core.u_exit.send_beat_q == beat) &&
               (u_core.u_exit.send_buf_q == !read_buffer) &&
               same(flags_of_exit(u_core.u_exit.u_syndrome.meta_q[!read_buffer]), sending) &&
          (u_core.u_exit.send_first_q == sending.first) &&
          (u_core.u_exit.send_last_q == sending.last) &&
          (u_core.u_exit.send_tail_q == sending.tail) &&
          (u_core.u_exit.send_quarter_q == SET_QUARTER) &&
          (u_core.u_exit.send_first_beat_q == (sending.tail ? BEAT_W'(FIRST_TAIL) : '0)) &&
          (u_core.u_exit.send_end_beat_q == BEAT_W'(beats_of(sending) - CYCLE_W'(1))) &&
          (u_core.u_exit.send_info_end_q == BEAT_W'(FIRST_TAIL - 1)) &&
          (u_core.u_exit.send_final_q == BEAT_W'(beats_of(sending) - CYCLE_W'(1)));
    end
  end

  // Output registers hold the beat of the line port cycle after this one
  always_comb begin
    flags_t              next;
    logic   [BEAT_W-1:0] beat;
    logic                due;

    next = (cycle == CYCLE_W'(SET_P - 1)) ? held : leaving;
    beat = (cycle == CYCLE_W'(SET_P - 1)) ? '0 : BEAT_W'(cycle + CYCLE_W'(1));
    due  = next.valid && ((cycle == CYCLE_W'(SET_P - 1)) || (cycle + CYCLE_W'(1) < beats_of(next))) &&
           (!next.tail || (beat >= BEAT_W'(FIRST_TAIL)));

    ok[11] = (u_core.u_exit.tvalid_q == due) &&
             (u_core.u_exit.tlast_q ==
              (due && next.last && (beat == BEAT_W'(beats_of(next) - CYCLE_W'(1))))) &&
             (!due || ((u_core.u_exit.tuser_q[OUT_TAIL] == next.tail) &&
                       (u_core.u_exit.tuser_q[OUT_SOF] ==
                        (next.first && (beat == (next.tail ? BEAT_W'(FIRST_TAIL) : '0))))));
  end

  // ---------------------------------------------------------------------------
  // Counters of the checks
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [NUMBER_W-1:0] pending;
    logic [NUMBER_W-1:0] younger;
    logic [  BEAT_W : 0] seen;
    logic [ CYCLE_W-1:0] first_cycle;

    ok[12]  = 1'b1;
    younger = '0;
    for (int d = 0; d <= SET_W + 1; d++) begin
      if (record[d].valid) begin
        if (g_exit_order.u_exit_order_props.history_q[d].number !=
            g_exit_order.u_exit_order_props.accepted_q - younger - NUMBER_W'(1)) begin
          ok[12] = 1'b0;
        end
        younger = younger + NUMBER_W'(1);
      end
    end

    // The leaving record counts as emitted after its first beat
    first_cycle = leaving.tail ? CYCLE_W'(FIRST_TAIL) : '0;
    pending     = younger;
    if (leaving.valid && (cycle > first_cycle)) begin
      pending = pending - NUMBER_W'(1);
    end
    if (g_exit_order.u_exit_order_props.accepted_q - g_exit_order.u_exit_order_props.emitted_q !=
        pending) begin
      ok[12] = 1'b0;
    end

    // Beats of the leaving position seen before this cycle
    seen = '0;
    if (leaving.valid && (cycle < beats_of(leaving))) begin
      if (!leaving.tail) begin
        seen = (BEAT_W + 1)'(cycle);
      end else if (cycle > CYCLE_W'(FIRST_TAIL)) begin
        seen = (BEAT_W + 1)'(cycle - CYCLE_W'(FIRST_TAIL));
      end
    end
    if ((BEAT_W + 1)'(g_exit_order.u_exit_order_props.out_beat_q) != seen) begin
      ok[12] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    a_invariant_grid : assert (ok[0]);
    a_invariant_idle : assert (ok[1]);
    a_invariant_input : assert (ok[2]);
    a_invariant_slot : assert (ok[3]);
    a_invariant_set : assert (ok[4]);
    a_invariant_tag : assert (ok[5]);
    a_invariant_drain : assert (ok[6]);
    a_invariant_history : assert (ok[7]);
    a_invariant_exit_request : assert (ok[8]);
    a_invariant_capture : assert (ok[9]);
    a_invariant_send : assert (ok[10]);
    a_invariant_output : assert (ok[11]);
    a_invariant_counts : assert (ok[12]);
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar n = 0; n < CHECKS; n++) begin : g_check
    a_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) ok[n])
    else $error("exit order invariant %0d broken", n);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
