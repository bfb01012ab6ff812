// =============================================================================
// dmg_enc_input.sv : encoder information input and beat buffer
// =============================================================================

module dmg_enc_input
  import dmg_pkg::*;
#(
    parameter type enc_check_t = dmg_pkg::enc_check_t,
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

    // Enable, pending set, and the L, J and Z that a first beat takes
    input logic           enable,
    input logic           pending_valid,
    input logic [L_W-1:0] set_l,
    input logic [J_W-1:0] set_j,
    input logic [Z_W-1:0] set_z,

    // Late check in the cutoff cycle, take in the clock after it
    input  enc_check_t check,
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
  localparam int unsigned FILL_W  = $clog2(SLOTS + 1);
  localparam int unsigned BEAT_W  = QUARTER_W;
  localparam int unsigned WINDOW  = HD_BEATS;
  localparam int unsigned STATE_W = 2;
  // verilog_format: on

  typedef enum logic [STATE_W-1:0] {
    IN_FIRST = STATE_W'(0),  // waiting for the first beat of a frame
    IN_FRAME = STATE_W'(1),
    IN_DROP  = STATE_W'(2)   // dropping beats after a missing TLAST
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
  in_state_e                          state_q;
  in_state_e                          state_d;
  logic      [ POS_W-1:0]             pos_q;
  logic      [ POS_W-1:0]             pos_d;
  logic      [BEAT_W-1:0]             beat_q;
  logic      [BEAT_W-1:0]             beat_d;
  logic                               frame_q;
  logic                               frame_d;
  logic                               started_q;
  logic                               took_q;
  logic                               send_frame_q;
  logic      [ POS_W-1:0]             last_cut_q;
  quarter_t                           quarter_q;
  quarter_t                           set_quarter;
  logic                               last_beat;

  logic      [SLOT_W-1:0]             head_q;
  logic      [FILL_W-1:0]             count_q;
  logic      [SLOT_W-1:0]             tail;
  place_t    [ SLOTS-1:0]             slot_place;
  logic      [ SLOTS-1:0][INFO_W-1:0] slot_data;

  logic                               ready;
  logic                               held;
  logic                               accept;
  logic                               first;
  logic                               due;
  logic                               late;
  logic                               behind;
  logic                               store;
  logic      [   L_W-1:0]             due_pos_q;
  place_t                             place;

  logic                               start;
  logic                               started;
  logic      [ POS_W-1:0]             last_cut;
  logic      [ POS_W-1:0]             next_pos;
  logic      [BEAT_W-1:0]             next_beat;
  logic      [LATE_W-1:0]             missing_now;
  logic      [LATE_W-1:0]             missing_next;

  logic      [WINDOW-1:0]             window_valid;
  place_t    [WINDOW-1:0]             window_place;
  logic      [WINDOW-1:0][INFO_W-1:0] window_data;
  logic      [WINDOW-1:0]             match;
  logic      [WINDOW-1:0]             next_valid;
  place_t    [WINDOW-1:0]             next_place;
  logic      [WINDOW-1:0]             start_next;
  logic      [WINDOW-1:0]             cont_next;
  logic      [WINDOW-1:0]             match_start_q;
  logic      [WINDOW-1:0]             match_cont_q;
  logic                               full;
  logic      [FILL_W-1:0]             take_count;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  // The take of this clock acts on the state that the cutoff cycle left, so
  // its freed places and its frame start count for TREADY already.
  assign start         = cut.valid && cut.start;
  assign started       = started_q || start;
  assign last_cut      = !cut.valid ? last_cut_q : cut.start ? '0 : cut.pos;

  assign full          = (count_q == FILL_W'(SLOTS));
  assign held          = (state_q == IN_FIRST) && (!enable || !started);
  assign ready         = (state_q == IN_DROP) || ((!full || match[0]) && !held);
  assign accept        = s_info_tvalid && s_info_tready;

  // TREADY comes from flops, and is forced low while the block is in reset
  assign s_info_tready = rst_n && ready;

  // ---------------------------------------------------------------------------
  // Beat numbering
  // ---------------------------------------------------------------------------
  // The last information position L-J and the last beat Q-1 of a position
  // are registered with the first beat of a frame. Position 0 is never the
  // last information position, and the first beat finds its own Q from the
  // set it takes.
  assign set_quarter   = last_quarter(set_z);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_pos_q <= CFG_RESET.l - L_W'(CFG_RESET.j);
      quarter_q <= last_quarter(CFG_RESET.z);
    end else if (first) begin
      due_pos_q <= set_l - L_W'(set_j);
      quarter_q <= set_quarter;
    end
  end

  // Each candidate cut is compared from flops, and the frame start only
  // selects, which keeps the comparator off the start path
  always_comb begin
    first       = accept && (state_q == IN_FIRST);
    due         = (state_q == IN_FRAME) && (pos_q == POS_W'(due_pos_q)) && last_beat;
    behind      = cut.start ? (pos_q == '0) : (pos_q <= cut.pos);
    late        = (state_q == IN_FRAME) && started && (cut.valid ? behind : (pos_q <= last_cut_q));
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
        if (first) begin
          beat_d = (set_quarter == '0) ? '0 : BEAT_W'(1);
          pos_d  = (set_quarter == '0) ? POS_W'(1) : '0;
        end else begin
          beat_d = next_beat;
          pos_d  = next_pos;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  // A first beat in the clock of a start belongs to the frame after the one
  // that starts, so it clears the started flag again.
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

      if (start) begin
        started_q    <= 1'b1;
        send_frame_q <= frame_q;
      end
      if (first) begin
        started_q <= 1'b0;
        took_q    <= pending_valid;
      end
      last_cut_q <= last_cut;
    end
  end

  always_comb begin
    status          = '0;
    status.first    = first;
    status.take     = first && pending_valid;
    status.last_err = accept && (state_q != IN_DROP) && (s_info_tlast != due);
    status.waiting  = !started_q;
    status.ready    = !started_q && ((state_q != IN_FRAME) || (pos_q != '0));
    status.took     = took_q;
  end

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  // A stored beat is held here for one clock and written into its slot in
  // the next, so the handshake never reaches the slot enables. The count
  // includes the held beat from the clock after it is accepted, and the
  // window reads it in place of its slot until the write lands.
  logic   [ SLOTS-1:0] write_hot;
  logic   [ SLOTS-1:0] write_q;
  place_t              stage_place_q;
  logic   [INFO_W-1:0] stage_data_q;

  assign tail = head_q + SLOT_W'(count_q);

  always_comb begin
    for (int n = 0; n < SLOTS; n++) begin
      write_hot[n] = store && (tail == SLOT_W'(n));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q       <= '0;
      stage_place_q <= '0;
    end else begin
      write_q       <= write_hot;
      stage_place_q <= place;
    end
  end

  // Loaded in every clock, only a stored beat is written on
  always_ff @(posedge clk) begin
    stage_data_q <= s_info_tdata;
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  // One register and write enable per slot, read through the window
  // multiplexers below, so that no array is taken for a memory
  for (genvar n = 0; n < SLOTS; n++) begin : g_slot
    place_t              place_q;
    logic   [INFO_W-1:0] data_q;

    // No reset on the data, a slot is read only once the count covers it
    always_ff @(posedge clk) begin
      if (write_q[n]) begin
        data_q <= stage_data_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        place_q <= '0;
      end else if (write_q[n]) begin
        place_q <= stage_place_q;
      end
    end

    assign slot_place[n] = write_q[n] ? stage_place_q : place_q;
    assign slot_data[n]  = write_q[n] ? stage_data_q : data_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + SLOT_W'(take_count);
      count_q <= count_q + FILL_W'(store) - take_count;
    end
  end

  // Window read, slot b of the window is slot head + b
  always_comb begin
    for (int b = 0; b < WINDOW; b++) begin
      window_place[b] = '0;
      window_data[b]  = '0;
      for (int n = 0; n < SLOTS; n++) begin
        if (SLOT_W'(head_q + SLOT_W'(b)) == SLOT_W'(n)) begin
          window_place[b] = window_place[b] | slot_place[n];
          window_data[b]  = window_data[b] | slot_data[n];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late beats
  // ---------------------------------------------------------------------------
  // Beats of the checked position that the input has not reached by the end
  // of the cutoff cycle. Both counts come from flops, and the beat of this
  // clock only selects between them.
  function automatic logic [LATE_W-1:0] missing(
      input logic [POS_W-1:0] pos, input logic [BEAT_W-1:0] beat, input logic [POS_W-1:0] checked,
      input quarter_t quarter);
    logic [LATE_W-1:0] result;
    if (pos == checked) begin
      result = LATE_W'(quarter) + LATE_W'(1) - LATE_W'(beat);
    end else if (pos < checked) begin
      result = LATE_W'(quarter) + LATE_W'(1);
    end else begin
      result = '0;
    end
    return result;
  endfunction

  assign last_beat    = (beat_q == quarter_q);
  assign next_beat    = last_beat ? '0 : beat_q + BEAT_W'(1);
  assign next_pos     = last_beat ? pos_q + POS_W'(1) : pos_q;
  assign missing_now  = missing(pos_q, beat_q, check.pos, quarter_q);
  assign missing_next = missing(next_pos, next_beat, check.pos, quarter_q);

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  // Stored beats of a position are its beats 0 to k-1 and wait at the head of
  // the buffer when it is taken, so window slot b holds beat b when it
  // matches. Both candidates of a take are compared in the cutoff cycle, on
  // the window as the store of that clock leaves it, and the take only
  // selects. The head cannot move in between, since takes come only in the
  // last cycle of a slot.
  always_comb begin
    for (int b = 0; b < WINDOW; b++) begin
      window_valid[b] = (FILL_W'(b) < count_q);
      if (window_valid[b]) begin
        next_valid[b] = 1'b1;
        next_place[b] = window_place[b];
      end else begin
        next_valid[b] = store && (FILL_W'(b) == count_q);
        next_place[b] = place;
      end
      start_next[b] = next_valid[b] && (next_place[b].frame == frame_d) &&
                      (next_place[b].pos == '0);
      cont_next[b]  = next_valid[b] && cut.info && (next_place[b].frame == send_frame_q) &&
                      (next_place[b].pos == cut.pos);
      match[b] = cut.valid && (cut.start ? match_start_q[b] : match_cont_q[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_start_q <= '0;
      match_cont_q  <= '0;
    end else begin
      match_start_q <= start_next;
      match_cont_q  <= cont_next;
    end
  end

  // Both candidate counts come from the match flops, so the frame start
  // only selects one of them
  logic [FILL_W-1:0] take_start;
  logic [FILL_W-1:0] take_cont;

  always_comb begin
    take_start = '0;
    take_cont  = '0;
    for (int b = 0; b < WINDOW; b++) begin
      take_start = take_start + FILL_W'(match_start_q[b]);
      take_cont  = take_cont + FILL_W'(match_cont_q[b]);
    end
    take_count = !cut.valid ? '0 : cut.start ? take_start : take_cont;
  end

  always_comb begin
    taken = '0;
    for (int b = 0; b < WINDOW; b++) begin
      taken.info[b*INFO_W+:INFO_W] = match[b] ? window_data[b] : '0;
    end

    // Only the frame being sent can be late, and a TLAST or the due beat in
    // this clock ends its input.
    if (check.valid && started_q && (state_q == IN_FRAME)) begin
      if (!accept) begin
        taken.late = missing_now;
      end else if (!s_info_tlast && !due) begin
        taken.late = missing_next;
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
  assert property (@(posedge clk) disable iff (!rst_n) s_info_tvalid && !s_info_tready |=> $stable(
      s_info_tdata
  ) && $stable(
      s_info_tlast
  ))
  else $error("information beat changed before it was accepted");

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FILL_W'(SLOTS))
  else $error("beat buffer holds %0d beats", count_q);

  a_store_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    store |-> (count_q < FILL_W'(SLOTS)) || (take_count != '0))
  else $error("beat stored into a full buffer");

  a_accept_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && full |-> (state_q == IN_DROP) || (take_count != '0))
  else $error("beat accepted into a full buffer that no take frees");

  // Input stage
  a_stage_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_q))
  else $error("held beat written into more than one slot");

  a_stage_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) store |=> $onehot(write_q))
  else $error("stored beat lost before its slot write");

  a_stage_from_store :
  assert property (@(posedge clk) disable iff (!rst_n) (write_q != '0) |-> $past(store))
  else $error("slot written without a stored beat");

  // The held beat is the newest in the buffer, so its write overwrites no
  // beat that is still waiting
  a_stage_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_q != '0) |-> (count_q != '0) &&
      (write_q == (SLOTS'(1) << SLOT_W'(head_q + SLOT_W'(count_q - FILL_W'(1))))))
  else $error("held beat not at the tail of the buffer");

  for (genvar n = 0; n < SLOTS; n++) begin : g_check_stage
    a_stage_written_once :
    assert property (@(posedge clk) disable iff (!rst_n) write_q[n] |=> !write_q[n])
    else $error("slot %0d written in two clocks in a row", n);
  end

  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n) take_count == FILL_W'($countones(match)))
  else $error("take of %0d beats where %0d match", take_count, $countones(match));

  a_late_on_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    late == ((state_q == IN_FRAME) && started && (pos_q <= last_cut)))
  else $error("position %0d compared with a stale cut", pos_q);

  a_take_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) take_count <= count_q)
  else $error("take of %0d beats from a buffer of %0d", take_count, count_q);

  // A beat of the frame being sent whose position was already cut never
  // leaves the head, and TREADY stays low once the buffer behind it fills.
  a_head_not_stranded :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_valid[0] && (window_place[0].frame == send_frame_q) |->
      (window_place[0].pos > last_cut_q))
  else $error("head beat of position %0d behind the cut of %0d", window_place[0].pos, last_cut_q);

  // The take matches exactly the stored beats of its position
  for (genvar b = 0; b < WINDOW; b++) begin : g_check_take
    a_take_matches_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      cut.valid |-> match[b] == (window_valid[b] &&
        (cut.start ? (window_place[b].frame == frame_q) && (window_place[b].pos == '0)
                   : cut.info && (window_place[b].frame == send_frame_q) &&
                     (window_place[b].pos == cut.pos))))
    else $error("take of window slot %0d differs from the buffer", b);
  end

  a_frame_terms_held :
  assert property (@(posedge clk) disable iff (!rst_n) !first |=> $stable(
      due_pos_q
  ) && $stable(
      quarter_q
  ))
  else $error("last information position or Q changed inside a frame");

  a_beat_in_position :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == IN_FRAME) |-> beat_q <= quarter_q)
  else $error("beat %0d of a position of %0d beats", beat_q, quarter_q + 1);

  a_set_z_valid :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> z_valid(set_z))
  else $error("first beat takes Z %0d", set_z);

  a_due_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) due_pos_q >= L_W'(L_MIN - J_MAX))
  else $error("last information position %0d below L_MIN - J_MAX", due_pos_q);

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

  // The beats of a checked position that are not late are taken in the
  // next clock.
  a_late_and_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    check.valid && (taken.late != '0) |=>
      cut.valid && (take_count + FILL_W'($past(
      taken.late
  )) == FILL_W'($past(
      quarter_q
  )) + FILL_W'(1)))
  else $error("late and taken beats of a position do not add up to Q");

  a_start_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    cut.valid && cut.start |-> status.waiting && status.ready)
  else $error("frame started without position 0 present");

  a_first_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> started)
  else $error("first beat of a frame accepted while another waits for its start");
`endif

endmodule
