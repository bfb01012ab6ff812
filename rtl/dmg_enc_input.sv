// =============================================================================
// dmg_enc_input.sv : encoder information input and beat buffer
// =============================================================================

module dmg_enc_input
  import dmg_pkg::*;
#(
    parameter type enc_cut_t   = dmg_pkg::enc_cut_t,
    parameter type enc_take_t  = dmg_pkg::enc_take_t,
    parameter type enc_input_t = dmg_pkg::enc_input_t
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Information input
    input  logic              s_info_tvalid,
    output logic              s_info_tready,
    input  logic [INFO_W-1:0] s_info_tdata,
    input  logic              s_info_tlast,

    // Enable, pending set and the L of the newest frame
    input logic           enable,
    input logic           pending_valid,
    input logic [L_W-1:0] frame_l,

    // Cutoff of the next slot
    input  enc_cut_t   cut,
    output enc_take_t  taken,
    output enc_input_t status
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned SLOTS   = INFO_BUFFER;
  localparam int unsigned SLOT_W  = $clog2(SLOTS);
  localparam int unsigned FILL_W = $clog2(SLOTS + 1);
  localparam int unsigned BEAT_W  = $clog2(HD_BEATS);
  localparam int unsigned WINDOW  = HD_BEATS;

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(HD_BEATS - 1);
  // verilog_format: on

  typedef enum logic [1:0] {
    IN_FIRST = 2'd0,  // waiting for the first beat of a frame
    IN_FRAME = 2'd1,
    IN_DROP  = 2'd2   // dropping beats after a missing TLAST
  } in_state_e;

  // Place of a stored beat in its frame
  typedef struct packed {
    logic              frame;
    logic [POS_W-1:0]  pos;
    logic [BEAT_W-1:0] beat;
  } place_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  in_state_e                            state_q;
  in_state_e                            state_d;
  logic      [   POS_W-1:0]             pos_q;
  logic      [   POS_W-1:0]             pos_d;
  logic      [  BEAT_W-1:0]             beat_q;
  logic      [  BEAT_W-1:0]             beat_d;
  logic                                 frame_q;
  logic                                 frame_d;
  logic                                 started_q;
  logic                                 took_q;
  logic                                 send_frame_q;
  logic      [   POS_W-1:0]             last_cut_q;

  logic      [  INFO_W-1:0]             slot_data_q [SLOTS];
  place_t                               slot_place_q[SLOTS];
  logic      [  SLOT_W-1:0]             head_q;
  logic      [ FILL_W-1:0]             count_q;

  logic                                 ready;
  logic                                 held;
  logic                                 accept;
  logic                                 first;
  logic                                 due;
  logic                                 late;
  logic                                 store;
  logic      [   L_W-1:0]               due_pos;
  place_t                               place;

  logic      [  WINDOW-1:0]             window_valid;
  place_t    [  WINDOW-1:0]             window_place;
  logic      [  WINDOW-1:0][INFO_W-1:0] window_data;
  logic      [  WINDOW-1:0]             match;
  logic                                 match_frame;
  logic      [ FILL_W-1:0]             take_count;
  logic                                 same_frame;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  assign held   = (state_q == IN_FIRST) && (!enable || !started_q);
  assign ready  = (state_q == IN_DROP) || ((count_q < FILL_W'(SLOTS)) && !held);
  assign accept = s_info_tvalid && s_info_tready;

  // TREADY comes from flops, and is forced low while the block is in reset
  assign s_info_tready = rst_n && ready;

  // ---------------------------------------------------------------------------
  // Beat numbering
  // ---------------------------------------------------------------------------
  assign due_pos = frame_l - L_W'(TAILS + 1);

  always_comb begin
    first       = accept && (state_q == IN_FIRST);
    due         = (state_q == IN_FRAME) && (pos_q == POS_W'(due_pos)) && (beat_q == LAST_BEAT);
    late        = (state_q == IN_FRAME) && started_q && (pos_q <= last_cut_q);
    store       = accept && (state_q != IN_DROP) && !late;

    frame_d     = first ? !frame_q : frame_q;

    place.frame = frame_d;
    place.pos   = first ? '0 : pos_q;
    place.beat  = first ? '0 : beat_q;
  end

  always_comb begin
    state_d = state_q;
    pos_d   = pos_q;
    beat_d  = beat_q;

    if (accept) begin
      if (state_q == IN_DROP) begin
        if (s_info_tlast) begin
          state_d = IN_FIRST;
        end
      end else if (s_info_tlast) begin
        state_d = IN_FIRST;
      end else if (due) begin
        state_d = IN_DROP;
      end else begin
        state_d = IN_FRAME;
        beat_d  = place.beat + BEAT_W'(1);
        pos_d   = (place.beat == LAST_BEAT) ? place.pos + POS_W'(1) : place.pos;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  // A start by the cutoff of this clock wins over the first beat, which can
  // only be the first beat of the frame that starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= IN_FIRST;
      pos_q        <= '0;
      beat_q       <= '0;
      frame_q      <= 1'b0;
      started_q    <= 1'b1;
      took_q       <= 1'b0;
      send_frame_q <= 1'b0;
      last_cut_q   <= '0;
    end else begin
      state_q <= state_d;
      pos_q   <= pos_d;
      beat_q  <= beat_d;
      frame_q <= frame_d;

      if (first) begin
        started_q <= 1'b0;
        took_q    <= pending_valid;
      end
      if (cut.valid && cut.start) begin
        started_q    <= 1'b1;
        send_frame_q <= frame_d;
      end
      if (cut.valid) begin
        last_cut_q <= cut.start ? '0 : cut.pos;
      end
    end
  end

  always_comb begin
    status          = '0;
    status.first    = first;
    status.take     = first && pending_valid;
    status.last_err = accept && (state_q != IN_DROP) && (s_info_tlast != due);
    status.waiting  = !started_q || first;
    status.ready    = status.waiting && ((state_d != IN_FRAME) || (pos_d != '0));
    status.took     = first ? pending_valid : took_q;
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (store) begin
      slot_data_q[SLOT_W'(head_q+SLOT_W'(count_q))] <= s_info_tdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < SLOTS; n++) begin
        slot_place_q[n] <= '0;
      end
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (store) begin
        slot_place_q[SLOT_W'(head_q+SLOT_W'(count_q))] <= place;
      end
      head_q  <= head_q + SLOT_W'(take_count);
      count_q <= count_q + FILL_W'(store) - take_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Cutoff
  // ---------------------------------------------------------------------------
  // Stored beats of a position are its beats 0 to k-1 and wait at the head of
  // the buffer when its cutoff comes, so window slot b holds beat b when it
  // matches. A beat accepted in the cutoff clock is seen in the window too.
  assign match_frame = cut.start ? frame_d : send_frame_q;

  always_comb begin
    for (int b = 0; b < WINDOW; b++) begin
      if (FILL_W'(b) < count_q) begin
        window_valid[b] = 1'b1;
        window_place[b] = slot_place_q[SLOT_W'(head_q+SLOT_W'(b))];
        window_data[b]  = slot_data_q[SLOT_W'(head_q+SLOT_W'(b))];
      end else begin
        window_valid[b] = store && (FILL_W'(b) == count_q);
        window_place[b] = place;
        window_data[b]  = s_info_tdata;
      end

      match[b] = cut.valid && cut.info && window_valid[b] &&
                 (window_place[b].frame == match_frame) && (window_place[b].pos == cut.pos);
    end
  end

  always_comb begin
    take_count = '0;
    for (int b = 0; b < WINDOW; b++) begin
      take_count = take_count + FILL_W'(match[b]);
    end
  end

  // The input is still on the frame being sent when it started and no first
  // beat came since.
  assign same_frame = started_q && !first && (state_d == IN_FRAME);

  always_comb begin
    taken = '0;
    for (int b = 0; b < WINDOW; b++) begin
      taken.info[b*INFO_W+:INFO_W] = match[b] ? window_data[b] : '0;
    end

    if (cut.valid && cut.info && !cut.start && same_frame) begin
      if (pos_d == cut.pos) begin
        taken.late = LATE_W'(HD_BEATS) - LATE_W'(beat_d);
      end else if (pos_d < cut.pos) begin
        taken.late = LATE_W'(HD_BEATS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_info_tready)
  else $error("s_info_tready high during reset");

  a_info_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_info_tvalid && !s_info_tready |=> s_info_tvalid)
  else $error("s_info_tvalid dropped before its beat was accepted");

  a_info_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_info_tvalid && !s_info_tready |=> $stable(s_info_tdata) && $stable(s_info_tlast))
  else $error("information beat changed before it was accepted");

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FILL_W'(SLOTS))
  else $error("beat buffer holds %0d beats", count_q);

  a_store_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> (count_q < FILL_W'(SLOTS)))
  else $error("beat stored into a full buffer");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == IN_FIRST) || (state_q == IN_FRAME) || (state_q == IN_DROP))
  else $error("illegal input state");

  for (genvar b = 0; b < WINDOW; b++) begin : g_check_window
    a_match_in_place :
    assert property (@(posedge clk) disable iff (!rst_n)
      match[b] |-> (window_place[b].beat == BEAT_W'(b)))
    else $error("window slot %0d holds beat %0d of the position cut", b, window_place[b].beat);

    if (b > 0) begin : g_prefix
      a_match_prefix :
      assert property (@(posedge clk) disable iff (!rst_n) match[b] |-> match[b-1])
      else $error("stored beats of the position cut are not a prefix");
    end
  end

  a_late_only_on_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    (taken.late != '0) |-> (take_count + FILL_W'(taken.late) == FILL_W'(HD_BEATS)))
  else $error("late and taken beats of a position do not add up to four");

  a_start_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    cut.valid && cut.start |-> status.waiting && status.ready)
  else $error("frame started without position 0 present");

  a_first_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> started_q)
  else $error("first beat of a frame accepted while another waits for its start");
`endif

endmodule
