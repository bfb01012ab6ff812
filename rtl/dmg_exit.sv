// =============================================================================
// dmg_exit.sv : exit unit and decoder output formatter
// =============================================================================

module dmg_exit
  import dmg_pkg::*;
#(
    parameter  type         grid_t        = dmg_pkg::grid_t,
    parameter  type         exit_req_t    = dmg_pkg::exit_req_t,
    parameter  type         query_edges_t = dmg_pkg::query_edges_t,
    parameter  type         commit_t      = dmg_pkg::commit_t,
    parameter  type         position_t    = dmg_pkg::position_t,
    parameter  type         exit_stats_t  = dmg_pkg::exit_stats_t,
    parameter  type         bank_hot_t    = dmg_pkg::bank_hot_t,
    parameter  bit          VARIANT_A     = 1'b0,
    localparam int unsigned DATA_W        = VARIANT_A ? HD_W : SOFT_W
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Slot grid and applied period, grid.first and grid.last are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input grid_t           grid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [P_W-1:0] period,

    // Capture of the target
    input  exit_req_t              req,
    output logic      [BANK_W-1:0] exit_bank,
    input  position_t              exit_data,

    // Commit snoop, the decoded bank is for the store
    input commit_t commit,

    // Code table query
    output exit_req_t    query,
    input  query_edges_t query_edges,

    // Decoder output stream
    output logic                  m_tvalid,
    output logic [    DATA_W-1:0] m_tdata,
    output logic [OUT_USER_W-1:0] m_tuser,
    output logic                  m_tlast,

    // Per-position counts
    output exit_stats_t stats
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned BUFFERS   = 2;
  localparam int unsigned HELD_W    = VARIANT_A ? M : $bits(position_t);
  localparam int unsigned BEAT_W    = $clog2(BEATS);
  localparam int unsigned CHUNK_W   = $clog2(BEATS);
  localparam int unsigned HD_SEL_W  = $clog2(HD_BEATS);
  localparam int unsigned ARM_LEAD  = 3;                  // arm at grid cycle P-3

  localparam logic [CHUNK_W-1:0] PARITY_CHUNK = CHUNK_W'(TAIL_BEAT);
  // verilog_format: on

  typedef logic [BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  exit_req_t   [   BUFFERS-1:0]             held;
  logic        [   BUFFERS-1:0][HELD_W-1:0] held_data;
  logic        [   BUFFERS-1:0]             free;
  exit_stats_t [   BUFFERS-1:0]             counts;
  logic        [   BUFFERS-1:0]             unsat_next;

  logic                                     arm;
  // Phase and bank of the armed position are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  exit_req_t                                armed;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t                                    arm_first;
  beat_t                                    arm_end;
  beat_t                                    arm_slot_end;
  beat_t                                    arm_final;
  logic                                     rd_ptr_q;
  logic                                     send_active_q;
  beat_t                                    send_beat_q;
  logic        [   CHUNK_W-1:0]             send_chunk_q;
  logic                                     send_buf_q;
  logic                                     send_first_q;
  logic                                     send_last_q;
  logic                                     send_tail_q;
  logic                                     send_cadence_q;
  quarter_t                                 send_quarter_q;
  beat_t                                    send_first_beat_q;
  beat_t                                    send_end_beat_q;
  beat_t                                    send_info_end_q;
  beat_t                                    send_final_q;
  punct_t                                   send_pending_q;
  logic        [   PBEAT_W-1:0]             next_parity;
  logic                                     release_buf;
  logic                                     emit;
  logic                                     first_beat;
  logic                                     end_beat;
  logic        [    DATA_W-1:0]             beat_data;

  logic                                     tvalid_q;
  logic        [    DATA_W-1:0]             tdata_q;
  logic        [OUT_USER_W-1:0]             tuser_q;
  logic                                     tlast_q;
  logic                                     out_buf_q;
  logic                                     stats_valid_q;
  exit_stats_t                              out_counts;

  // ---------------------------------------------------------------------------
  // Capture, hard decisions and counts
  // ---------------------------------------------------------------------------
  dmg_exit_syndrome #(
      .exit_req_t   (exit_req_t),
      .query_edges_t(query_edges_t),
      .commit_t     (commit_t),
      .position_t   (position_t),
      .exit_stats_t (exit_stats_t),
      .bank_hot_t   (bank_hot_t),
      .VARIANT_A    (VARIANT_A)
  ) u_syndrome (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .exit_bank  (exit_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (query),
      .query_edges(query_edges),
      .held       (held),
      .held_data  (held_data),
      .free       (free),
      .counts     (counts),
      .unsat_next (unsat_next)
  );

  // ---------------------------------------------------------------------------
  // Beat sequencer
  // ---------------------------------------------------------------------------
  // Arm one clock before the load of beat 0, which is due at cycle 0 of the
  // next slot and so is loaded at grid cycle P-2.
  assign armed       = held[rd_ptr_q];
  assign arm         = (grid.cycle == (period - P_W'(ARM_LEAD))) && armed.valid;
  assign release_buf = send_active_q && (send_beat_q == send_final_q);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_release
    assign free[b] = release_buf && (send_buf_q == 1'(b));
  end

  // First and end beat sent, Q hard-decision beats or the 2Q + n_s soft
  // beats of the line cadence, from beat 2Q for a tail position. The last
  // of Q hard-decision beats is beat Q - 1, which is the quarter itself.
  always_comb begin
    arm_first    = armed.tail ? BEAT_W'(parity_beat(armed.quarter)) : '0;
    arm_slot_end = BEAT_W'(slot_beats(armed.sent, armed.quarter) - CYCLE_W'(1));
    if (VARIANT_A) begin
      arm_end = BEAT_W'(armed.quarter);
      if (armed.tail) begin
        arm_end = BEAT_W'(parity_beat(armed.quarter) + CYCLE_W'(armed.quarter));
      end
    end else begin
      arm_end = arm_slot_end;
    end
  end

  // The buffer is held to the end of the line beats, or to the last zero
  // beat of a variant A tail when that comes later.
  assign arm_final = (arm_end > arm_slot_end) ? arm_end : arm_slot_end;

  // Lowest parity beat still to send
  always_comb begin
    next_parity = '0;
    for (int n = PARITY_BEATS - 1; n >= 0; n--) begin
      if (send_pending_q[n]) begin
        next_parity = PBEAT_W'(n);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q          <= 1'b0;
      send_active_q     <= 1'b0;
      send_beat_q       <= '0;
      send_chunk_q      <= '0;
      send_buf_q        <= 1'b0;
      send_first_q      <= 1'b0;
      send_last_q       <= 1'b0;
      send_tail_q       <= 1'b0;
      send_cadence_q    <= 1'b0;
      send_quarter_q    <= '0;
      send_first_beat_q <= '0;
      send_end_beat_q   <= '0;
      send_info_end_q   <= '0;
      send_final_q      <= '0;
      send_pending_q    <= '0;
    end else if (arm) begin
      rd_ptr_q          <= !rd_ptr_q;
      send_active_q     <= 1'b1;
      send_beat_q       <= '0;
      send_chunk_q      <= '0;
      send_buf_q        <= rd_ptr_q;
      send_first_q      <= armed.first;
      send_last_q       <= armed.last;
      send_tail_q       <= armed.tail;
      send_cadence_q    <= armed.cadence;
      send_quarter_q    <= armed.quarter;
      send_first_beat_q <= arm_first;
      send_end_beat_q   <= arm_end;
      send_info_end_q   <= BEAT_W'(parity_beat(armed.quarter) - CYCLE_W'(1));
      send_final_q      <= arm_final;
      send_pending_q    <= armed.sent;
    end else if (send_active_q) begin
      send_beat_q <= send_beat_q + BEAT_W'(1);

      // Parity cycles carry the sent beats in order, each from its own chunk
      // of the parity column whatever Z is
      if (send_beat_q >= send_info_end_q) begin
        send_chunk_q   <= PARITY_CHUNK + CHUNK_W'(next_parity);
        send_pending_q <= send_pending_q & (send_pending_q - punct_t'(1));
      end else begin
        send_chunk_q <= send_chunk_q + CHUNK_W'(1);
      end

      if (send_beat_q == send_final_q) begin
        send_active_q <= 1'b0;
      end
    end
  end

  assign emit = send_active_q && (send_beat_q >= send_first_beat_q) && (send_beat_q <= send_end_beat_q);
  assign first_beat = (send_beat_q == send_first_beat_q);
  assign end_beat = (send_beat_q == send_end_beat_q);

  // Data of this beat
  if (VARIANT_A) begin : g_hard_beats
    always_comb begin
      logic [HELD_W-1:0] info;

      info      = held_data[send_buf_q];
      beat_data = info[send_beat_q[HD_SEL_W-1:0]*HD_W+:HD_W];
      if (send_tail_q) begin
        beat_data = '0;
      end
    end
  end else begin : g_soft_beats
    always_comb begin
      logic [HELD_W-1:0] flat;

      flat      = held_data[send_buf_q];
      beat_data = flat[send_chunk_q*SOFT_W+:SOFT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  // The counts of a position reach its buffer in the clock that loads its
  // first beat at P = 8, so the UNSAT bit is loaded from the flag that the
  // buffer takes in that clock and the counts are read in the beat cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q      <= 1'b0;
      tuser_q       <= '0;
      tlast_q       <= 1'b0;
      out_buf_q     <= 1'b0;
      stats_valid_q <= 1'b0;
    end else begin
      tvalid_q      <= emit;
      tlast_q       <= emit && end_beat && send_last_q;
      stats_valid_q <= emit && first_beat;
      if (emit) begin
        out_buf_q            <= send_buf_q;
        tuser_q[OUT_SOF]     <= send_first_q && first_beat;
        tuser_q[OUT_TAIL]    <= send_tail_q;
        tuser_q[OUT_UNSAT]   <= unsat_next[send_buf_q];
        tuser_q[OUT_CADENCE] <= send_cadence_q;
      end else begin
        tuser_q <= '0;
      end
    end
  end

  always_comb begin
    out_counts       = counts[out_buf_q];
    out_counts.valid = stats_valid_q;
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      tdata_q <= beat_data;
    end
  end

  assign m_tvalid = tvalid_q;
  assign m_tdata  = tdata_q;
  assign m_tuser  = tuser_q;
  assign m_tlast  = tlast_q;
  assign stats    = out_counts;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                  end_q;
  logic                  armed_valid_q;
  ctx_id_t               armed_ctx_q;
  logic                  armed_last_q;
  logic     [ POS_W-1:0] armed_pos_q;
  punct_t                armed_sent_q;
  quarter_t              start_quarter_q;
  quarter_t              end_quarter_q;
  punct_t                start_sent_q;
  // Variant A sends Q beats whatever the sent parity beats are
  /* verilator lint_off UNUSEDSIGNAL */
  punct_t                end_sent_q;
  int                    end_sent_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  frame_end_q;
  logic     [  BEAT_W:0] beat_count_q;
  logic     [  BEAT_W:0] beat_count;
  logic     [  BEAT_W:0] beats_expected;
  logic     [  BEAT_W:0] end_index;
  logic     [ CYCLE_W:0] end_cycle;
  logic     [CORR_W-1:0] corrected_max;
  int                    start_sent_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q           <= 1'b0;
      armed_valid_q   <= 1'b0;
      armed_ctx_q     <= '0;
      armed_last_q    <= 1'b0;
      armed_pos_q     <= '0;
      armed_sent_q    <= '0;
      start_quarter_q <= '0;
      end_quarter_q   <= '0;
      start_sent_q    <= '0;
      end_sent_q      <= '0;
      frame_end_q     <= 1'b0;
      beat_count_q    <= '0;
    end else begin
      if (arm) begin
        armed_valid_q <= 1'b1;
        armed_ctx_q   <= armed.ctx;
        armed_last_q  <= armed.last;
        armed_pos_q   <= armed.pos;
        armed_sent_q  <= armed.sent;
      end
      if (emit && first_beat) begin
        start_quarter_q <= send_quarter_q;
        start_sent_q    <= armed_sent_q;
        frame_end_q     <= armed_last_q;
      end
      if (emit && end_beat) begin
        end_quarter_q <= send_quarter_q;
        end_sent_q    <= armed_sent_q;
      end
      end_q <= emit && end_beat;
      if (m_tvalid) begin
        beat_count_q <= end_q ? '0 : beat_count;
      end
    end
  end

  assign beat_count = beat_count_q + (BEAT_W + 1)'(1);

  assign end_sent_count = int'(sent_count(end_sent_q));
  assign start_sent_count = int'(sent_count(start_sent_q));

  // Q beats in variant A, 2Q + n_s in variant B, of which a tail sends n_s
  if (VARIANT_A) begin : g_expect_hard
    assign beats_expected = (BEAT_W + 1)'(int'(end_quarter_q) + 1);
    assign end_index = (BEAT_W + 1)'((m_tuser[OUT_TAIL] ? 3 : 1) * (int'(end_quarter_q) + 1) - 1);
  end else begin : g_expect_soft
    assign beats_expected = (BEAT_W + 1)'((m_tuser[OUT_TAIL] ? 0 : 2 * (int'(end_quarter_q) + 1)) +
                                          end_sent_count);
    assign end_index = (BEAT_W + 1)'(2 * (int'(end_quarter_q) + 1) + end_sent_count - 1);
  end

  // Beat n of a slot leaves the port at grid cycle n - 1, beat 0 at P - 1
  assign end_cycle = (end_index == '0) ? (CYCLE_W + 1)'(period) - (CYCLE_W + 1)'(1) :
                                         (CYCLE_W + 1)'(end_index) - (CYCLE_W + 1)'(1);

  // Lanes below Z of the information column and of the sent parity beats
  always_comb begin
    corrected_max = CORR_W'(start_sent_count * LANES);
    if (!m_tuser[OUT_TAIL]) begin
      corrected_max = corrected_max + CORR_W'(size_of(start_quarter_q));
    end
  end

  a_capture_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    req.valid |-> grid.cycle == CYCLE_W'(CAPTURE_X))
  else $error("exit capture at grid cycle %0d", grid.cycle);

  a_beats_fit :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> CYCLE_W'(arm_final) < period)
  else
    $error("position %0d ends at beat %0d in a slot of %0d cycles", armed.pos, arm_final, period);

  // The counts are ready three clocks after the capture at cycle X, which at
  // P = 8 is the cycle of the first beat.
  a_counts_ready :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid |-> counts[out_buf_q].valid)
  else
    $error(
        "beat of position %0d at grid cycle %0d before its counts, P %0d",
        armed_pos_q,
        grid.cycle,
        period
    );

  a_arm_sender_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm |-> !send_active_q || (send_beat_q == send_final_q))
  else $error("output of position %0d started while beat %0d is due", armed.pos, send_beat_q);

  a_arm_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm && !armed.first |->
      armed_valid_q && !armed_last_q && (armed_ctx_q == armed.ctx) &&
      (armed.pos == armed_pos_q + POS_W'(1)))
  else $error("position %0d emitted after position %0d", armed.pos, armed_pos_q);

  a_arm_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    arm && armed.first |-> !armed_valid_q || armed_last_q)
  else $error("frame started after position %0d of an unfinished frame", armed_pos_q);

  a_beats_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !end_q |=> m_tvalid)
  else $error("gap inside the beats of a position");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && end_q |-> beat_count == beats_expected)
  else $error("position sent %0d beats, %0d expected", beat_count, beats_expected);

  a_last_beat_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && end_q |-> (CYCLE_W + 1)'(grid.cycle) == end_cycle)
  else $error("last output beat at grid cycle %0d, %0d expected", grid.cycle, end_cycle);

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_tvalid || m_tlast) |-> m_tlast == (m_tvalid && end_q && frame_end_q))
  else $error("TLAST %b on a beat of position %0d", m_tlast, armed_pos_q);

  a_first_beat_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |->
      grid.cycle == (m_tuser[OUT_TAIL] ? parity_beat(
      start_quarter_q
  ) - CYCLE_W'(1) : period - CYCLE_W'(1)))
  else $error("first output beat at grid cycle %0d", grid.cycle);

  a_stats_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |-> m_tvalid && (beat_count_q == '0))
  else $error("position counts away from the first beat");

  a_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !end_q |=>
      (m_tuser[OUT_USER_W-1:OUT_TAIL] == $past(
      m_tuser[OUT_USER_W-1:OUT_TAIL]
  )) && !m_tuser[OUT_SOF])
  else $error("TUSER changed inside a position");

  a_unsat_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_tuser[OUT_UNSAT] == (m_tvalid && counts[out_buf_q].unsat_flag)) &&
    (!m_tvalid || (counts[out_buf_q].unsat_flag == (counts[out_buf_q].unsat != '0))))
  else
    $error(
        "UNSAT %b on a beat of position %0d with %0d unsatisfied checks",
        m_tuser[OUT_UNSAT],
        armed_pos_q,
        counts[out_buf_q].unsat
    );

  a_unsat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats.valid |-> (stats.unsat <= UNSAT_W'(size_of(
      start_quarter_q
  ))) && (stats.corrected <= CORR_W'(2 * int'(size_of(
      start_quarter_q
  )))) && (stats.corrected <= corrected_max) && (stats.unsat_flag == (stats.unsat != '0)))
  else $error("counts %0d/%0d above Z", stats.unsat, stats.corrected);
`endif

endmodule
