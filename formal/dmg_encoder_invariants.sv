// =============================================================================
// dmg_encoder_invariants.sv : induction invariants of the encoder proof
// =============================================================================

// Names of the design and of the model are reached by upward reference from
// the proof harness.
module dmg_encoder_invariants
  import dmg_pkg::*;
#(
    parameter int unsigned SET_W = 4,
    parameter int unsigned SET_P = 20,
    parameter int unsigned SET_L = 16,
    parameter int unsigned SET_T = 3,
    parameter int unsigned SET_Z = M,
    parameter bit          SWITCH_Z = 1'b0,
    parameter cfg_t        SET   = CFG_RESET,
    // The set at Z = M that a frame may take in place of SET
    parameter cfg_t        SET_FULL = CFG_RESET
) (
    input logic clk,
    input logic rst_n
);

  // verilog_format: off
  localparam int unsigned SLOTS       = INFO_BUFFER;
  localparam int unsigned SLOT_W      = $clog2(SLOTS);
  localparam int unsigned FILL_W      = $clog2(SLOTS + 1);
  localparam int unsigned BEAT_W      = $clog2(HD_BEATS);
  localparam int unsigned INDEX_W     = POS_W + BEAT_W;
  localparam int unsigned FRAME_W     = 2;
  localparam int unsigned FRAMES      = 1 << FRAME_W;
  localparam int unsigned SLOT_NUM_W  = $clog2(RESET_GAP + 1);
  localparam int unsigned GAP_W       = $clog2(RESET_GAP);
  localparam int unsigned SINCE_W     = $clog2(CHANGE_GAP);
  localparam int unsigned AGE_W       = 5;
  localparam int unsigned CUTOFF_LEAD = 2;
  localparam int unsigned HALVES      = INFO_W / CODED_W;
  localparam int unsigned CHECKS      = 15;
  localparam int unsigned PHASE_W     = $clog2(PHASES);
  localparam quarter_t    SET_QUARTER = QUARTER_W'(4 * SET_Z / M - 1);
  // Destination code of the encoder's sum three row blocks ahead
  localparam logic [2:0] DST_NEXT3 = 3'd4;

  localparam logic [1:0] IN_FIRST = 2'd0;
  localparam logic [1:0] IN_FRAME = 2'd1;
  localparam logic [1:0] IN_DROP  = 2'd2;
  // verilog_format: on

  // A frame that has started is told from reset by its L
  if (SET_L == int'(CFG_RESET.l)) begin : g_length_check
    $error("the invariants need an L that differs from the reset L");
  end

  // Place of a buffered beat, as the information input keeps it
  typedef struct packed {
    logic              frame;
    logic [POS_W-1:0]  pos;
    logic [BEAT_W-1:0] beat;
  } place_t;

  function automatic logic [INDEX_W-1:0] index_of(input place_t place);
    return {place.pos, place.beat};
  endfunction

  // Index of the last information beat of a frame, Q beats a position
  function automatic logic [INDEX_W-1:0] last_index(input logic [J_W-1:0] j, input quarter_t quarter);
    return {POS_W'(SET_L) - POS_W'(j), BEAT_W'(quarter)};
  endfunction

  // Index of the beat after and before a beat
  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index,
                                                    input quarter_t quarter);
    logic [POS_W-1:0] pos;
    logic [BEAT_W-1:0] beat;

    {pos, beat} = index;
    if (beat == BEAT_W'(quarter)) begin
      return {pos + POS_W'(1), BEAT_W'(0)};
    end
    return {pos, beat + BEAT_W'(1)};
  endfunction

  function automatic logic [INDEX_W-1:0] previous_index(input logic [INDEX_W-1:0] index,
                                                        input quarter_t quarter);
    logic [POS_W-1:0] pos;
    logic [BEAT_W-1:0] beat;

    {pos, beat} = index;
    if (beat == '0) begin
      return {pos - POS_W'(1), BEAT_W'(quarter)};
    end
    return {pos, beat - BEAT_W'(1)};
  endfunction

  // Beats from the first beat of position low up to the given beat
  function automatic logic [INDEX_W+1:0] beats_above(input logic [POS_W-1:0] low,
                                                     input logic [INDEX_W-1:0] index,
                                                     input quarter_t quarter);
    logic [POS_W-1:0] pos;
    logic [BEAT_W-1:0] beat;

    {pos, beat} = index;
    if (pos < low) begin
      return '0;
    end
    return (INDEX_W + 2)'(pos - low) * (INDEX_W + 2)'(int'(quarter) + 1) + (INDEX_W + 2)'(beat);
  endfunction

  // Parity beat carried at each parity cycle
  function automatic logic [PARITY_BEATS-1:0][PBEAT_W-1:0] order_of(input punct_t sent);
    logic [PARITY_BEATS-1:0][PBEAT_W-1:0] order;

    for (int n = 0; n < PARITY_BEATS; n++) begin
      order[n] = nth_sent(sent, PBEAT_W'(n));
    end
    return order;
  endfunction

  // Masks that APPLY accepts at the set's P, every phase sending a parity
  // beat and its slot holding them
  function automatic logic fits(input punct_set_t pm, input quarter_t quarter);
    logic result;

    result = 1'b1;
    for (int q = 0; q < PHASES; q++) begin
      if ((sent_parity(pm[q], quarter) == '0) ||
          (slot_beats(sent_parity(pm[q], quarter), quarter) > CYCLE_W'(SET_P))) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  function automatic logic [POS_W-1:0] info_last(input logic [J_W-1:0] j);
    return POS_W'(SET_L) - POS_W'(j);
  endfunction

  function automatic logic j_legal(input logic [J_W-1:0] j);
    return (j == J_W'(J_MIN)) || (j == J_W'(J_MAX));
  endfunction

  function automatic place_t place_of(input logic frame, input logic [INDEX_W-1:0] index);
    return '{frame: frame, pos: index[INDEX_W-1:BEAT_W], beat: index[BEAT_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic [   CYCLE_W-1:0]          cycle;
  logic [   CYCLE_W-1:0]          period;
  logic [   CYCLE_W-1:0]          period_before;
  logic [SLOT_NUM_W-1:0]          slot;
  logic [   FRAME_W-1:0]          in_frame;
  logic [     POS_W-1:0]          in_pos;
  logic [    BEAT_W-1:0]          in_beat;
  logic                           dropping;
  logic [   FRAME_W-1:0]          started;
  logic                           start_q;
  logic [   FRAME_W-1:0]          start_frame;
  logic                           start_next;
  logic [   FRAME_W-1:0]          start_next_frame;
  logic                           holds;
  logic [     POS_W-1:0]          out_pos;
  logic [   FRAME_W-1:0]          out_frame;
  logic                           armed;
  logic                           seen;
  logic [   FRAME_W-1:0]          t_frame;
  logic [     POS_W-1:0]          t_pos;
  logic [    BEAT_W-1:0]          t_beat;
  logic [    INFO_W-1:0]          t_data;
  logic [     AGE_W-1:0]          t_age;
  logic [    FRAMES-1:0][J_W-1:0] frame_j;
  quarter_t [FRAMES-1:0]          frame_quarter;
  punct_set_t [FRAMES-1:0]        frame_pm;
  always_comb begin
    cycle            = u_encoder_props.cycle_q;
    period           = u_encoder_props.period_q;
    period_before    = u_encoder_props.period_before_q;
    slot             = u_encoder_props.slot_q;
    in_frame         = u_encoder_props.in_frame_q;
    in_pos           = u_encoder_props.in_pos_q;
    in_beat          = u_encoder_props.in_beat_q;
    dropping         = u_encoder_props.dropping_q;
    started          = u_encoder_props.started_q;
    start_q          = u_encoder_props.start_q;
    start_frame      = u_encoder_props.start_frame_q;
    start_next       = u_encoder_props.start_next_q;
    start_next_frame = u_encoder_props.start_next_frame_q;
    holds            = u_encoder_props.holds_q;
    out_pos          = u_encoder_props.out_pos_q;
    out_frame        = u_encoder_props.out_frame_q;
    armed            = u_encoder_props.armed_q;
    seen             = u_encoder_props.seen_q;
    t_frame          = u_encoder_props.t_frame_q;
    t_pos            = u_encoder_props.t_pos_q;
    t_beat           = u_encoder_props.t_beat_q;
    t_data           = u_encoder_props.t_data_q;
    t_age            = u_encoder_props.t_age_q;
    frame_j          = u_encoder_props.frame_j_q;
    frame_quarter    = u_encoder_props.frame_quarter_q;
    frame_pm         = u_encoder_props.frame_pm_q;
  end

  // ---------------------------------------------------------------------------
  // Design state
  // ---------------------------------------------------------------------------
  logic   [CYCLE_W-1:0]             grid_cycle;
  logic   [    P_W-1:0]             grid_period;
  logic   [  GAP_W-1:0]             gap;
  logic   [SINCE_W-1:0]             since_end;
  logic                             active;
  logic   [  POS_W-1:0]             pos;
  logic                             out_active;
  logic   [    L_W-1:0]             send_l;
  logic   [        1:0]             in_state;
  logic   [  POS_W-1:0]             input_pos;
  logic   [ BEAT_W-1:0]             input_beat;
  logic                             frame_bit;
  logic                             waiting;
  logic                             took;
  logic                             send_frame;
  logic   [  POS_W-1:0]             last_cut;
  logic   [ SLOT_W-1:0]             head;
  logic   [ FILL_W-1:0]             count;
  logic   [  SLOTS-1:0]             write;
  place_t [  SLOTS-1:0]             entry;
  logic   [  SLOTS-1:0][INFO_W-1:0] entry_data;
  cfg_t                             newest;

  always_comb begin
    grid_cycle  = u_encoder.cycle_q;
    grid_period = u_encoder.period_q;
    gap         = u_encoder.gap_q;
    since_end   = u_encoder.since_end_q;
    active      = u_encoder.active_q;
    pos         = u_encoder.pos_q;
    out_active  = u_encoder.out_active_q;
    send_l      = u_encoder.send_l_q;
    in_state    = u_encoder.u_input.state_q;
    input_pos   = u_encoder.u_input.pos_q;
    input_beat  = u_encoder.u_input.beat_q;
    frame_bit   = u_encoder.u_input.frame_q;
    waiting     = !u_encoder.u_input.started_q;
    took        = u_encoder.u_input.took_q;
    send_frame  = u_encoder.u_input.send_frame_q;
    last_cut    = u_encoder.u_input.last_cut_q;
    head        = u_encoder.u_input.head_q;
    count       = u_encoder.u_input.count_q;
    write       = u_encoder.u_input.write_q;
    newest      = u_code_table.g_encoder.newest_q;

    // Entry b is the b-th oldest beat in the buffer
    for (int b = 0; b < SLOTS; b++) begin
      entry[b]      = u_encoder.u_input.slot_place[SLOT_W'(head+SLOT_W'(b))];
      entry_data[b] = u_encoder.u_input.slot_data[SLOT_W'(head+SLOT_W'(b))];
    end
  end

  // ---------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------
  logic                 ever;
  logic                 in_frame_state;
  logic   [INDEX_W-1:0] in_index;
  logic   [FRAME_W-1:0] begun;
  logic   [FRAME_W-1:0] taken_frames;
  logic   [INDEX_W+1:0] base;
  logic                 work;
  logic   [  POS_W-1:0] work_pos;
  logic   [FRAME_W-1:0] work_frame;
  logic                 t_bit;
  place_t               t_place;
  logic                 t_working;
  logic                 t_sending;
  logic                 t_waiting;
  logic                 not_cut;
  logic                 work_on_time;
  logic                 send_on_time;
  logic   [    J_W-1:0] newest_j;
  logic   [    J_W-1:0] send_j;
  logic   [    J_W-1:0] t_j;
  quarter_t             newest_quarter;
  quarter_t             send_quarter;
  quarter_t             t_quarter;
  quarter_t             out_quarter;
  punct_set_t           newest_pm;
  punct_set_t           send_pm;
  punct_t               out_sent;
  always_comb begin
    // A frame has started since reset
    ever           = (send_l == L_W'(SET_L));

    in_frame_state = (in_state == IN_FRAME);
    in_index       = {in_pos, in_beat};
    begun          = in_frame + FRAME_W'(!dropping && (in_index != '0));

    // The model counts a start at the cutoff, the design one clock later
    taken_frames   = started - FRAME_W'(start_q);

    // First beat of the frame taken last that is still buffered
    base           = (INDEX_W + 2)'({(POS_W + 1)'(last_cut) + (POS_W + 1)'(1), BEAT_W'(0)});

    // Position whose parity is worked out in this slot, the one the model
    // sends in the next slot
    work           = start_next || (holds && (out_pos != POS_W'(SET_L - 1)));
    work_pos       = start_next ? '0 : out_pos + POS_W'(1);
    work_frame     = start_next ? start_next_frame : out_frame;

    // Frame n is frame bit !n[0] in the design
    t_bit          = !t_frame[0];
    t_place        = place_of(t_bit, {t_pos, t_beat});
    t_waiting      = waiting && (t_frame == taken_frames);
    t_working      = work && (work_frame == t_frame);
    t_sending      = holds && (out_frame == t_frame);
    not_cut        = t_waiting || (t_working && (work_pos < t_pos));

    // A beat is on time when it came by the cutoff, two cycles before the
    // slot of the parity and a whole slot before the slot that sends it
    work_on_time   = seen && (t_age >= AGE_W'(cycle) + AGE_W'(CUTOFF_LEAD));
    send_on_time   = seen &&
                     (t_age >= AGE_W'(cycle) + AGE_W'(CUTOFF_LEAD) + AGE_W'(period_before));

    // J of the newest frame on the input, of the frame taken last and of the
    // tracked frame
    newest_j       = frame_j[begun-FRAME_W'(1)];
    send_j         = frame_j[taken_frames-FRAME_W'(1)];
    t_j            = frame_j[t_frame];
    newest_quarter = frame_quarter[begun-FRAME_W'(1)];
    send_quarter   = frame_quarter[taken_frames-FRAME_W'(1)];
    t_quarter      = frame_quarter[t_frame];
    out_quarter    = frame_quarter[out_frame];
    newest_pm      = frame_pm[begun-FRAME_W'(1)];
    send_pm        = frame_pm[taken_frames-FRAME_W'(1)];
    out_sent       = sent_parity(frame_pm[out_frame][out_pos[PHASE_W-1:0]], out_quarter);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [CHECKS-1:0] ok;

  // Grid and reset gap, which the design counts two slots ahead
  always_comb begin
    ok[0] = (grid_cycle == cycle) && (grid_period == period) && (cycle < period) &&
            ((period_before == CYCLE_W'(SET_P)) || (period_before == CYCLE_W'(CFG_RESET.p))) &&
            (u_encoder.cutoff == (cycle == period - CYCLE_W'(2))) &&
            (u_encoder.wrap == (cycle == period - CYCLE_W'(1))) &&
            (slot <= SLOT_NUM_W'(RESET_GAP)) &&
            ((slot >= SLOT_NUM_W'(RESET_GAP - 2)) ? (gap == GAP_W'(RESET_GAP - 2))
                                                  : (SLOT_NUM_W'(gap) == slot));
  end

  // Sets of the newest and the sending frame
  always_comb begin
    cfg_t newest_set;

    newest_set = (newest_quarter == SET_QUARTER) ? SET : SET_FULL;
    newest_set.j = newest_j;
    newest_set.pm = newest_pm;
    ok[1] = (newest == (took ? newest_set : CFG_RESET)) && (!took || j_legal(newest_j)) &&
        (!took || fits(newest_pm, newest_quarter)) && (!ever || fits(send_pm, send_quarter)) &&
        (u_encoder.changes_q ==
         ((newest.w != u_encoder.send_w_q) || (newest.p != u_encoder.send_p_q))) &&
        (u_encoder.u_input.due_pos_q ==
         (took ? L_W'(info_last(newest_j)) : (CFG_RESET.l - L_W'(CFG_RESET.j)))) &&
        (u_encoder.u_input.quarter_q == (took ? newest_quarter : last_quarter(CFG_RESET.z)));
    if (ever) begin
      ok[1] = ok[1] && took && (u_encoder.send_w_q == W_W'(SET_W)) &&
              (u_encoder.send_p_q == P_W'(SET_P)) &&
              ((period == CYCLE_W'(SET_P)) || (start_next && (period == CYCLE_W'(CFG_RESET.p)))) &&
              (u_code_table.g_encoder.send_t_q == T_W'(SET_T)) && j_legal(send_j) &&
              (u_encoder.send_j_q == send_j) && (u_encoder.send_info_end_q == info_last(send_j)) &&
              (u_encoder.send_quarter_q == send_quarter) && (u_encoder.send_pm_q == send_pm);
    end else begin
      ok[1] = ok[1] && !active && !out_active && !holds && !start_next && (last_cut == '0) &&
              (u_encoder.send_w_q == CFG_RESET.w) && (u_encoder.send_p_q == CFG_RESET.p) &&
              (period == CFG_RESET.p) && (send_l == CFG_RESET.l) &&
              (u_code_table.g_encoder.send_t_q == CFG_RESET.t) &&
              (u_encoder.send_j_q == CFG_RESET.j) &&
              (u_encoder.send_quarter_q == last_quarter(CFG_RESET.z)) &&
              (u_encoder.send_pm_q == CFG_RESET.pm) &&
              (u_encoder.send_info_end_q == POS_W'(CFG_RESET.l - L_W'(CFG_RESET.j))) &&
              (since_end == ((gap >= GAP_W'(CHANGE_GAP - 3)) ? SINCE_W'(CHANGE_GAP - 1)
                                                              : SINCE_W'(gap) + SINCE_W'(2)));
    end
  end

  // Position of the parity slot, the one the model sends next
  always_comb begin
    ok[2] = (active == work);
    if (active) begin
      ok[2] = ok[2] && ever && (pos == work_pos) && (work_pos < POS_W'(SET_L)) &&
              (work_frame == taken_frames - FRAME_W'(1)) &&
              (u_encoder.first_q == start_next) && (u_encoder.new_set_q == start_next) &&
              (u_encoder.last_q == (pos == POS_W'(SET_L - 1))) &&
              (u_encoder.tail_q == (pos > info_last(send_j))) && (last_cut == pos) &&
          (T_W'(u_encoder.phase_q) < u_code_table.g_encoder.send_t_q);
    end else if (ever) begin
      ok[2] = ok[2] && (last_cut == POS_W'(SET_L - 1));
    end
  end

  // Position of the output slot
  always_comb begin
    ok[13] = (out_active == holds);
    if (holds) begin
      ok[13] = ok[13] && ever && (out_pos < POS_W'(SET_L)) &&
               (out_frame == taken_frames - FRAME_W'(1) - FRAME_W'(start_next)) &&
               (u_encoder.out_first_q == (out_pos == '0)) &&
               (u_encoder.out_last_q == (out_pos == POS_W'(SET_L - 1))) &&
               (u_encoder.out_tail_q == (out_pos > info_last(frame_j[out_frame]))) &&
               (u_encoder.out_beats_q == slot_beats(out_sent, out_quarter)) &&
               fits(frame_pm[out_frame], out_quarter) &&
               (u_encoder.out_parity_q == parity_beat(out_quarter));
    end
  end

  // Sent parity beats of the position in its parity slot, and their output
  // order a clock after they load at the slot boundary
  always_comb begin
    punct_t sent;

    sent   = sent_parity(u_encoder.send_pm_q[pos[PHASE_W-1:0]], u_encoder.send_quarter_q);
    ok[14] = !active || ((u_encoder.sent_q == sent) &&
                         ((cycle == '0) ||
                          ((u_encoder.pick_q == order_of(sent)) &&
                           (u_encoder.slot_end_q == slot_beats(sent, u_encoder.send_quarter_q)))));
  end

  // Frame start, one clock after the model's, and taken a slot before its
  // first position is worked out
  always_comb begin
    ok[3] = (!start_q || ((cycle == period - CYCLE_W'(1)) && (start_frame == started - FRAME_W'(1)))) &&
            (!u_encoder.wrap || (u_encoder.start == start_q)) && !(start_q && start_next) &&
            (!start_next || (start_next_frame == taken_frames - FRAME_W'(1))) &&
            (!start_next || !holds || (out_pos == POS_W'(SET_L - 1))) &&
            (!start_q || !holds || (out_pos >= POS_W'(SET_L - 2)));
  end

  // Beat numbers of the information input
  always_comb begin
    ok[4] = ((in_state == IN_FIRST) || in_frame_state || (in_state == IN_DROP)) &&
            (dropping == (in_state == IN_DROP)) &&
            ((in_state == IN_FIRST) == (!dropping && (in_index == '0))) &&
            (!dropping || (in_index == '0)) && (!in_frame_state || (in_pos <= info_last(newest_j)))
        && (frame_bit == (in_frame_state ? !in_frame[0] : in_frame[0])) &&
        ((in_state == IN_FIRST) || took) && (in_beat <= BEAT_W'(newest_quarter));
    if (in_frame_state) begin
      ok[4] = ok[4] && (input_pos == in_pos) && (input_beat == in_beat);
    end
  end

  // Waiting and sending frames
  always_comb begin
    ok[5] = 1'b1;
    if (waiting) begin
      ok[5] = (taken_frames == begun - FRAME_W'(1)) && took && (send_frame != frame_bit);
    end else begin
      ok[5] = (taken_frames == begun) && (!in_frame_state || (ever && (send_frame == frame_bit)));
    end
    for (int f = 0; f < FRAMES; f++) begin
      ok[5] = ok[5] && j_legal(frame_j[f]) &&
              ((frame_quarter[f] == SET_QUARTER) ||
               (frame_quarter[f] == last_quarter(CFG_RESET.z)));

      // A frame took masks that fit, or holds the reset masks
      ok[5] = ok[5] && (fits(frame_pm[f], frame_quarter[f]) || (frame_pm[f] == CFG_RESET.pm));
    end

    // Without the switch, every frame that has begun is at the Z of the set
    if (!SWITCH_Z) begin
      ok[5] = ok[5] && (!took || (newest_quarter == SET_QUARTER)) &&
              (!ever || (send_quarter == SET_QUARTER)) &&
              (!armed || (t_quarter == SET_QUARTER)) && (!holds || (out_quarter == SET_QUARTER));
    end
    if (ever) begin
      ok[5] = ok[5] && (send_frame == taken_frames[0]);
    end else begin
      ok[5] = ok[5] && (taken_frames == '0) && !send_frame;
    end
  end

  // Beat buffer, the stage write lands in the newest entry
  always_comb begin
    ok[6] = (count <= FILL_W'(SLOTS)) && ((write & (write - SLOTS'(1))) == '0) &&
            ((write == '0) ||
             ((count != '0) &&
              (write == (SLOTS'(1) << SLOT_W'(head + SLOT_W'(count - FILL_W'(1)))))));
  end

  // Beats of the frame taken last above the cut, then those of the waiting
  // frame
  always_comb begin
    ok[7] = 1'b1;
    if (count != '0) begin
      ok[7] = (active && (entry[0] == place_of(send_frame, base[INDEX_W-1:0])) &&
               (base <= (INDEX_W + 2)'(last_index(send_j, send_quarter)))) ||
          (waiting && (entry[0] == place_of(frame_bit, '0)));
    end
    for (int b = 0; b < SLOTS; b++) begin
      logic     [J_W-1:0] entry_j;
      quarter_t           entry_quarter;

      entry_j       = (entry[b].frame == send_frame) ? send_j : newest_j;
      entry_quarter = (entry[b].frame == send_frame) ? send_quarter : newest_quarter;
      if (FILL_W'(b) < count) begin
        if ((index_of(entry[b]) > last_index(entry_j, entry_quarter)) ||
            (entry[b].beat > BEAT_W'(entry_quarter))) begin
          ok[7] = 1'b0;
        end
      end
      if (FILL_W'(b + 1) < count) begin
        if (!(((entry[b+1].frame == entry[b].frame) &&
               (index_of(entry[b+1]) == next_index(index_of(entry[b]), entry_quarter))) ||
              (waiting && (entry[b].frame == send_frame) &&
               (entry[b+1] == place_of(frame_bit, '0))))) begin
          ok[7] = 1'b0;
        end
      end
    end
  end

  // Every beat of an input frame that is not cut is buffered
  always_comb begin
    ok[8] = 1'b1;
    if (in_frame_state && waiting) begin
      ok[8] = (count != '0) &&
          (entry[SLOT_W'(count-FILL_W'(1))] ==
           place_of(frame_bit, previous_index(in_index, newest_quarter)));
    end else if (in_frame_state) begin
      ok[8] = ((INDEX_W + 2)'(count) == beats_above(last_cut + POS_W'(1), in_index, newest_quarter));
    end
  end

  // Tracked place in the model and in the buffer
  always_comb begin
    logic found;
    logic stray;
    logic place_ok;
    logic input_ok;

    found = 1'b0;
    stray = 1'b0;
    for (int b = 0; b < SLOTS; b++) begin
      if ((FILL_W'(b) < count) && (entry[b] == t_place)) begin
        stray = 1'b1;
        if (entry_data[b] == t_data) begin
          found = 1'b1;
        end
      end
    end

    // The tracked frame waits, or is worked out or sent and its place not
    // yet checked
    if (t_waiting) begin
      place_ok = (t_frame == begun - FRAME_W'(1));
    end else begin
      place_ok = (t_working && (work_pos <= t_pos)) ||
                 (t_sending && ((out_pos < t_pos) ||
                                ((out_pos == t_pos) && (cycle <= CYCLE_W'({t_beat, 1'b1})))));
    end

    // While its input runs, the place is seen once the input has passed it
    input_ok = (t_frame != in_frame) ||
               ((in_index != '0) && !dropping && (seen == (in_index > {t_pos, t_beat})));

    ok[9] = !seen || (t_age != '0);
    if (armed) begin
      ok[9] = ok[9] && (t_pos <= info_last(t_j)) && (t_beat <= BEAT_W'(t_quarter)) && place_ok &&
              input_ok && (seen || !stray) && (!(seen && not_cut) || found);
    end
  end

  // Information column of the tracked position in its parity slot, then its
  // two coded beats on the way out in the slot that sends it
  always_comb begin
    logic [HALVES-1:0][CODED_W-1:0] halves;
    logic [CYCLE_W-1:0]             coded;

    ok[10] = 1'b1;
    if (armed && t_working && (work_pos == t_pos)) begin
      ok[10] = (u_encoder.info_q[t_beat*INFO_W+:INFO_W] == (work_on_time ? t_data : '0));
    end
    halves = send_on_time ? t_data : '0;
    if (armed && t_sending && (out_pos == t_pos)) begin
      for (int h = 0; h < HALVES; h++) begin
        coded = CYCLE_W'({t_beat, 1'b0}) + CYCLE_W'(h);
        if (coded == cycle) begin
          ok[10] = ok[10] && (u_encoder.m_coded_tdata == halves[h]);
        end else if (coded > cycle) begin
          ok[10] = ok[10] && (u_encoder.out_beat_q[coded-cycle] == halves[h]);
        end
      end
    end
  end

  // No offset-3 contribution in a (3,6) frame, whose far sum stays clear. A
  // rotation lands a clock after its issue, at P = 8 in the next slot.
  logic           issue_active_q;
  logic [J_W-1:0] issue_j_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_j_q      <= CFG_RESET.j;
    end else begin
      issue_active_q <= active;
      issue_j_q      <= u_encoder.send_j_q;
    end
  end

  always_comb begin
    ok[11] = !(u_encoder.exec_q.valid && (u_encoder.exec_q.dst == DST_NEXT3)) ||
             (issue_active_q && (issue_j_q == J_W'(J_MAX)));
    ok[12] = !(active && (send_j != J_W'(J_MAX)) &&
               (!u_encoder.first_q || (cycle > CYCLE_W'(2)))) ||
             (u_encoder.ahead_q[2] == '0);
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_invariant_grid : assert (ok[0]);
      a_invariant_sets : assert (ok[1]);
      a_invariant_slot : assert (ok[2]);
      a_invariant_output : assert (ok[13]);
      a_invariant_sent : assert (ok[14]);
      a_invariant_start : assert (ok[3]);
      a_invariant_input : assert (ok[4]);
      a_invariant_frames : assert (ok[5]);
      a_invariant_stage : assert (ok[6]);
      a_invariant_order : assert (ok[7]);
      a_invariant_buffered : assert (ok[8]);
      a_invariant_tracked : assert (ok[9]);
      a_invariant_taken : assert (ok[10]);
      a_offset3_only_j4 : assert (ok[11]);
      a_far_sum_clear_j3 : assert (ok[12]);
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar n = 0; n < CHECKS; n++) begin : g_check
    a_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) ok[n])
    else $error("encoder invariant %0d broken", n);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
