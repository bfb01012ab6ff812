// =============================================================================
// dmg_encoder.sv : streaming encoder, grid, parity and coded output
// =============================================================================

module dmg_encoder
  import dmg_pkg::*;
#(
    parameter type enc_ctrl_t   = dmg_pkg::enc_ctrl_t,
    parameter type enc_status_t = dmg_pkg::enc_status_t,
    parameter type enc_req_t    = dmg_pkg::enc_table_req_t,
    parameter type enc_rsp_t    = dmg_pkg::enc_table_rsp_t,
    parameter type enc_check_t  = dmg_pkg::enc_check_t,
    parameter type enc_cut_t    = dmg_pkg::enc_cut_t,
    parameter type enc_take_t   = dmg_pkg::enc_take_t,
    parameter type enc_input_t  = dmg_pkg::enc_input_t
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

    // Register file, the shift table of the pending set is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_ctrl_t   ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output enc_status_t status,

    // Encoder context in the code table, newest.i is not needed
    output enc_req_t table_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Coded output
    output logic                   m_coded_tvalid,
    output logic [    CODED_W-1:0] m_coded_tdata,
    output logic [LINE_USER_W-1:0] m_coded_tuser,
    output logic                   m_coded_tlast
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned GAP_W      = $clog2(RESET_GAP);
  localparam int unsigned SINCE_W    = $clog2(CHANGE_GAP);
  localparam int unsigned OPS        = 2 * DL;            // rotations per slot
  localparam int unsigned OP_W       = $clog2(OPS);
  localparam int unsigned OFFSET_W   = $clog2(DL);
  localparam int unsigned COL_BEATS  = M / CODED_W;       // coded beats of a column at Z = M
  localparam int unsigned SPAN_W     = L_W + 1;
  localparam int unsigned SRC_W      = 2;
  localparam int unsigned DST_W      = 3;

  // The cutoff decides the slot two ahead of the one that holds it, so the
  // reset gap is done two slots before the first slot it allows.
  localparam logic [GAP_W-1:0]   GAP_DONE    = GAP_W'(RESET_GAP - 2);
  localparam logic [SINCE_W-1:0] CHANGE_DONE = SINCE_W'(CHANGE_GAP - 1);
  localparam logic [SINCE_W-1:0] SINCE_RESET = SINCE_W'(2);
  localparam int unsigned        PHASE_SEL_W = $clog2(PHASES);
  // verilog_format: on

  typedef logic [M-1:0] column_t;
  typedef logic [BEATS-1:0][CODED_W-1:0] beats_t;
  typedef logic [PARITY_BEATS-1:0][CODED_W-1:0] parity_beats_t;

  // Parity beat carried at each parity cycle of a slot
  typedef logic [PARITY_BEATS-1:0][PBEAT_W-1:0] pick_t;

  // Operand and destination of one rotation
  typedef enum logic [SRC_W-1:0] {
    SRC_INFO   = SRC_W'(0),
    SRC_SIGMA  = SRC_W'(1),
    SRC_PARITY = SRC_W'(2)
  } src_e;

  typedef enum logic [DST_W-1:0] {
    DST_SIGMA  = DST_W'(0),  // start of the row block of this position
    DST_PARITY = DST_W'(1),
    DST_NEXT1  = DST_W'(2),  // row blocks one to three positions ahead
    DST_NEXT2  = DST_W'(3),
    DST_NEXT3  = DST_W'(4)
  } dst_e;

  typedef struct packed {
    src_e                src;
    dst_e                dst;
    logic [OFFSET_W-1:0] offset;
    logic                column;
    logic                inverse;
  } op_t;

  typedef struct packed {
    logic            valid;
    logic            first;    // first position of a frame
    logic [OP_W-1:0] index;
    dst_e            dst;
    quarter_t        quarter;
    shift_t          shift;
  } exec_t;

  // The eight rotations of a slot, in the order of slot cycles 0 to 7. The
  // inverse shift waits one clock for the sum, and the parity terms wait
  // for the parity.
  // verilog_format: off
  localparam op_t OP_TABLE[OPS] = '{
    '{src: SRC_INFO,   dst: DST_SIGMA,  offset: OFFSET_W'(0), column: 1'b0, inverse: 1'b0},
    '{src: SRC_INFO,   dst: DST_NEXT1,  offset: OFFSET_W'(1), column: 1'b0, inverse: 1'b0},
    '{src: SRC_SIGMA,  dst: DST_PARITY, offset: OFFSET_W'(0), column: 1'b1, inverse: 1'b1},
    '{src: SRC_INFO,   dst: DST_NEXT2,  offset: OFFSET_W'(2), column: 1'b0, inverse: 1'b0},
    '{src: SRC_PARITY, dst: DST_NEXT1,  offset: OFFSET_W'(1), column: 1'b1, inverse: 1'b0},
    '{src: SRC_PARITY, dst: DST_NEXT2,  offset: OFFSET_W'(2), column: 1'b1, inverse: 1'b0},
    '{src: SRC_INFO,   dst: DST_NEXT3,  offset: OFFSET_W'(3), column: 1'b0, inverse: 1'b0},
    '{src: SRC_PARITY, dst: DST_NEXT3,  offset: OFFSET_W'(3), column: 1'b1, inverse: 1'b0}
  };
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  enc_check_t               check;
  enc_cut_t                 cut;
  enc_take_t                taken;
  enc_input_t               input_status;

  logic       [CYCLE_W-1:0] cycle_q;
  logic       [CYCLE_W-1:0] next_cycle;
  logic       [    P_W-1:0] period_q;
  logic       [  GAP_W-1:0] gap_q;
  logic       [SINCE_W-1:0] since_end_q;
  logic                     cutoff;
  logic                     wrap;
  logic                     gap_done;
  logic                     change_done;

  // Position whose parity is worked out in this slot, sent in the next
  logic                     active_q;
  logic       [  POS_W-1:0] pos_q;
  logic       [PHASE_W-1:0] phase_q;
  logic                     first_q;
  logic                     tail_q;
  logic                     last_q;
  logic                     new_set_q;

  // Frame started last, which the position above belongs to
  logic       [    L_W-1:0] send_l_q;
  logic       [    J_W-1:0] send_j_q;
  quarter_t                 send_quarter_q;
  logic       [  POS_W-1:0] send_info_end_q;
  logic       [    W_W-1:0] send_w_q;
  logic       [    P_W-1:0] send_p_q;
  punct_set_t               send_pm_q;

  // Sent parity beats of the position above, and their order at the output
  punct_t                   sent_q;
  punct_t                   next_sent;
  pick_t                    pick_q;
  logic       [CYCLE_W-1:0] slot_end_q;

  // Position sent in this slot
  logic                     out_active_q;
  logic                     out_first_q;
  logic                     out_tail_q;
  logic                     out_last_q;
  logic       [CYCLE_W-1:0] out_beats_q;
  logic       [CYCLE_W-1:0] out_parity_q;
  beats_t                   out_beat_q;

  logic       [    W_W-1:0] set_w;
  logic       [    P_W-1:0] set_p;
  logic       [    L_W-1:0] set_l;
  logic       [    J_W-1:0] set_j;
  quarter_t                 set_quarter;
  logic                     cont;
  logic                     start;
  logic                     changes_q;
  logic       [    W_W-1:0] next_w;
  logic       [    P_W-1:0] next_p;
  logic       [    L_W-1:0] input_l;
  logic       [    J_W-1:0] input_j;
  logic       [    Z_W-1:0] input_z;
  logic       [  POS_W-1:0] cont_pos;
  logic       [PHASE_W-1:0] phase_step;
  logic       [PHASE_W-1:0] next_phase;
  logic                     cont_tail;
  logic                     cont_last;
  logic                     next_active;

  // Parity datapath
  column_t                  info_q;
  column_t                  sigma_q;
  column_t                  parity_q;
  column_t    [     DL-2:0] ahead_q;
  op_t                      op;
  logic                     op_issue;
  logic                     op_used;
  shift_t                   op_shift;
  logic       [    Z_W-1:0] op_size;
  exec_t                    exec_q;
  (* keep *)
  shift_t     [ COPIES-1:0] rotate_shift_q;
  (* keep *)
  quarter_t   [ COPIES-1:0] rotate_quarter_q;
  column_t                  operand_q;
  column_t                  rotated;
  beats_t                   arranged;

  logic                     emit;
  logic       [CODED_W-1:0] out_data;
  logic                     out_sof;
  logic                     out_new_set;

  function automatic pick_t pick_of(input punct_t sent);
    pick_t pick;
    for (int n = 0; n < PARITY_BEATS; n++) begin
      pick[n] = nth_sent(sent, PBEAT_W'(n));
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Information input
  // ---------------------------------------------------------------------------
  // A first beat takes the pending set when there is one, so its L, J and Z
  // number the beats of the frame from that beat on.
  assign input_l = ctrl.pending_valid ? ctrl.pending.l : table_rsp.newest.l;
  assign input_j = ctrl.pending_valid ? ctrl.pending.j : table_rsp.newest.j;
  assign input_z = ctrl.pending_valid ? ctrl.pending.z : table_rsp.newest.z;

  dmg_enc_input #(
      .enc_check_t(enc_check_t),
      .enc_cut_t  (enc_cut_t),
      .enc_take_t (enc_take_t),
      .enc_input_t(enc_input_t)
  ) u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(s_info_tready),
      .s_info_tdata (s_info_tdata),
      .s_info_tlast (s_info_tlast),
      .enable       (ctrl.enable),
      .pending_valid(ctrl.pending_valid),
      .set_l        (input_l),
      .set_j        (input_j),
      .set_z        (input_z),
      .check        (check),
      .cut          (cut),
      .taken        (taken),
      .status       (input_status)
  );

  // ---------------------------------------------------------------------------
  // Slot grid
  // ---------------------------------------------------------------------------
  // The cutoff and the last cycle are flags decoded a clock ahead, because
  // the frame start and TREADY hang off them. P is at least 8, so neither
  // falls on cycle 0 and a new P never changes them.
  assign next_cycle = wrap ? '0 : cycle_q + CYCLE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cutoff <= 1'b0;
      wrap   <= 1'b0;
    end else begin
      cutoff <= !wrap && (cycle_q == CYCLE_W'(period_q - P_W'(3)));
      wrap   <= cutoff;
    end
  end

  // The empty-slot counts belong to the slot that the cutoff decides, two
  // ahead of the slot that holds them. P changes with the slot that sends
  // position 0 of a frame.
  assign gap_done    = (gap_q == GAP_DONE);
  assign change_done = (since_end_q == CHANGE_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      period_q    <= CFG_RESET.p;
      gap_q       <= '0;
      since_end_q <= SINCE_RESET;
    end else if (wrap) begin
      cycle_q <= '0;
      if (active_q && first_q) begin
        period_q <= send_p_q;
      end
      if (gap_q != GAP_DONE) begin
        gap_q <= gap_q + GAP_W'(1);
      end
      if (cont && cont_last) begin
        since_end_q <= '0;
      end else if (since_end_q != CHANGE_DONE) begin
        since_end_q <= since_end_q + SINCE_W'(1);
      end
    end else begin
      cycle_q <= next_cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame starts
  // ---------------------------------------------------------------------------
  // The cutoff cycle P-2 only counts the late beats. Everything else that it
  // decides is worked out in cycle P-1 from the state that the cutoff cycle
  // left, which keeps the information handshake off these paths, and takes
  // effect at the slot boundary.
  assign set_w       = table_rsp.newest.w;
  assign set_p       = table_rsp.newest.p;
  assign set_l       = table_rsp.newest.l;
  assign set_j       = table_rsp.newest.j;
  assign set_quarter = last_quarter(table_rsp.newest.z);

  // Whether the waiting frame changes W or P, kept in a flop from the take
  // and the start that change its terms
  assign next_w      = input_status.take ? ctrl.pending.w : set_w;
  assign next_p      = input_status.take ? ctrl.pending.p : set_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changes_q <= 1'b0;
    end else begin
      changes_q <= (next_w != (start ? set_w : send_w_q)) || (next_p != (start ? set_p : send_p_q));
    end
  end

  // The position that continues the frame comes from flops, and a start only
  // selects position 0, which is never a tail position. The last information
  // position L-J is latched with the frame, so the tail compare adds nothing
  // to the cutoff path.
  always_comb begin
    cont = active_q && !last_q;
    start = wrap && !cont && input_status.waiting && input_status.ready && gap_done &&
            (!changes_q || change_done);
    next_active = cont || start;

    phase_step = (T_W'(phase_q) + T_W'(1) == table_rsp.send_t) ? '0 : phase_q + PHASE_W'(1);
    cont_pos = pos_q + POS_W'(1);
    cont_tail = (pos_q >= send_info_end_q);
    cont_last = (SPAN_W'(cont_pos) + SPAN_W'(1) == SPAN_W'(send_l_q));

    check = '0;
    check.valid = cutoff && cont && !cont_tail;
    check.pos = cont_pos;

    cut = '0;
    cut.valid = wrap && next_active;
    cut.start = start;
    cut.info = !cont_tail;
    cut.pos = cont_pos;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      pos_q           <= '0;
      phase_q         <= '0;
      first_q         <= 1'b0;
      tail_q          <= 1'b0;
      last_q          <= 1'b0;
      new_set_q       <= 1'b0;
      send_l_q        <= CFG_RESET.l;
      send_j_q        <= CFG_RESET.j;
      send_quarter_q  <= last_quarter(CFG_RESET.z);
      send_info_end_q <= POS_W'(CFG_RESET.l - L_W'(CFG_RESET.j));
      send_w_q        <= CFG_RESET.w;
      send_p_q        <= CFG_RESET.p;
      send_pm_q       <= CFG_RESET.pm;
      sent_q          <= sent_parity(CFG_RESET.pm[0], last_quarter(CFG_RESET.z));
    end else if (wrap) begin
      active_q <= next_active;
      if (start) begin
        pos_q           <= '0;
        phase_q         <= '0;
        first_q         <= 1'b1;
        tail_q          <= 1'b0;
        last_q          <= 1'b0;
        new_set_q       <= input_status.took;
        send_l_q        <= set_l;
        send_j_q        <= set_j;
        send_quarter_q  <= set_quarter;
        send_info_end_q <= POS_W'(set_l - L_W'(set_j));
        send_w_q        <= set_w;
        send_p_q        <= set_p;
        send_pm_q       <= table_rsp.newest.pm;
        sent_q          <= next_sent;
      end else if (cont) begin
        pos_q     <= cont_pos;
        phase_q   <= phase_step;
        first_q   <= 1'b0;
        tail_q    <= cont_tail;
        last_q    <= cont_last;
        new_set_q <= 1'b0;
        sent_q    <= next_sent;
      end
    end
  end

  // Masks go by the frame-relative position, whatever T
  assign next_sent = start ? sent_parity(
      table_rsp.newest.pm[0], set_quarter
  ) : sent_parity(
      send_pm_q[cont_pos[PHASE_SEL_W-1:0]], send_quarter_q
  );

  // The output order of the parity beats is worked out from sent_q in the
  // clock after it loads. P is at least 8, so it is in place by the next
  // slot boundary, which keeps the mask decode off the output load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q     <= pick_of(sent_parity(CFG_RESET.pm[0], last_quarter(CFG_RESET.z)));
      slot_end_q <= line_beats(last_quarter(CFG_RESET.z));
    end else begin
      pick_q     <= pick_of(sent_q);
      slot_end_q <= slot_beats(sent_q, send_quarter_q);
    end
  end

  // The shifts of the next position's phase are looked up in the last cycle
  // of a slot, so they are in place for its first rotation in cycle 0.
  assign next_phase = start ? '0 : cont ? phase_step : phase_q;

  always_comb begin
    table_req         = '0;
    table_req.take    = input_status.take;
    table_req.start   = start;
    table_req.phase   = wrap ? next_phase : phase_q;
    table_req.pending = ctrl.pending;
  end

  // ---------------------------------------------------------------------------
  // Parity
  // ---------------------------------------------------------------------------
  // One rotator serves the slot before the one that sends the position.
  // Cycles 0 to 7 pick an operand and a shift, and the next clock rotates it
  // and adds it to its row-block sum. The parity is ready after cycle 3, and
  // the last sum three row blocks ahead is written in cycle 8, which at P = 8
  // is cycle 0 of the next slot, one clock ahead of the first sum that
  // reads it.
  always_ff @(posedge clk) begin
    if (cut.valid) begin
      info_q <= taken.info;
    end
  end

  assign op       = OP_TABLE[cycle_q[OP_W-1:0]];
  assign op_issue = active_q && (cycle_q < CYCLE_W'(OPS));

  // A rotation at a row-block offset of J or more keeps its cycle but writes
  // nothing, so at J = 3 the sum three row blocks ahead stays clear.
  assign op_used  = (J_W'(op.offset) < send_j_q);

  // The one forward rotator also serves the inverse shift, which becomes
  // (Z - shift) mod Z when it is registered
  assign op_size  = size_of(send_quarter_q);
  always_comb begin
    op_shift = table_rsp.row[op.offset][op.column];
    if (op.inverse && (op_shift != '0)) begin
      op_shift = shift_t'(op_size - Z_W'(op_shift));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_q <= '0;
    end else begin
      exec_q.valid   <= op_issue && op_used;
      exec_q.first   <= first_q;
      exec_q.index   <= cycle_q[OP_W-1:0];
      exec_q.dst     <= op.dst;
      exec_q.quarter <= send_quarter_q;
      exec_q.shift   <= op_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (op_issue) begin
      case (op.src)
        SRC_SIGMA:  operand_q <= sigma_q;
        SRC_PARITY: operand_q <= parity_q;
        default:    operand_q <= info_q;
      endcase
    end
  end

  // Each lane run of the rotator reads its own copy of the shift and size,
  // which keeps their buffer trees off the rotation path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_shift_q   <= '0;
      rotate_quarter_q <= '0;
    end else begin
      rotate_shift_q   <= {COPIES{op_shift}};
      rotate_quarter_q <= {COPIES{send_quarter_q}};
    end
  end

  dmg_qsn_shifter #(
      .LANES  (M),
      .LANE_W (1),
      .INVERSE(1'b0),
      .COPIES (COPIES)
  ) u_rotator (
      .shift   (rotate_shift_q),
      .quarter (rotate_quarter_q),
      .data_in (operand_q),
      .data_out(rotated)
  );

  // The sum of a frame's first row block starts from zero, and the sums
  // ahead are cleared with it, because they still hold the previous frame.
  // Lanes Z and above hold values that no rotation modulo Z reads.
  always_ff @(posedge clk) begin
    if (exec_q.valid) begin
      case (exec_q.dst)
        DST_SIGMA: begin
          sigma_q    <= (exec_q.first ? '0 : ahead_q[0]) ^ rotated;
          ahead_q[0] <= exec_q.first ? '0 : ahead_q[1];
          ahead_q[1] <= exec_q.first ? '0 : ahead_q[2];
          ahead_q[2] <= '0;
        end
        DST_PARITY: parity_q <= rotated;
        DST_NEXT1:  ahead_q[0] <= ahead_q[0] ^ rotated;
        DST_NEXT2:  ahead_q[1] <= ahead_q[1] ^ rotated;
        default:    ahead_q[2] <= ahead_q[2] ^ rotated;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Coded output
  // ---------------------------------------------------------------------------
  // The beats of a position are laid out in send order when it moves to the
  // output, information beats 0 to 2Q-1 and then the sent parity beats from
  // 2Q, and move down one beat a cycle. Punctured beats are computed but
  // never reach the output.
  parity_beats_t sent_beats;

  always_comb begin
    for (int n = 0; n < PARITY_BEATS; n++) begin
      sent_beats[n] = parity_q[pick_q[n]*CODED_W+:CODED_W];
    end
  end

  always_comb begin
    for (int n = 0; n < BEATS; n++) begin
      arranged[n] = '0;
      for (int q = 0; q < QUARTERS; q++) begin
        if (send_quarter_q == QUARTER_W'(q)) begin
          if (n < 2 * (q + 1)) begin
            arranged[n] = info_q[(n%COL_BEATS)*CODED_W+:CODED_W];
          end else if (n < 4 * (q + 1)) begin
            arranged[n] = sent_beats[(n-2*(q+1))%PARITY_BEATS];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_first_q  <= 1'b0;
      out_tail_q   <= 1'b0;
      out_last_q   <= 1'b0;
      out_beats_q  <= line_beats(last_quarter(CFG_RESET.z));
      out_parity_q <= parity_beat(last_quarter(CFG_RESET.z));
    end else if (wrap) begin
      out_active_q <= active_q;
      out_first_q  <= first_q;
      out_tail_q   <= tail_q;
      out_last_q   <= last_q;
      out_beats_q  <= slot_end_q;
      out_parity_q <= parity_beat(send_quarter_q);
    end
  end

  always_ff @(posedge clk) begin
    if (wrap) begin
      out_beat_q <= arranged;
    end else begin
      out_beat_q <= out_beat_q >> CODED_W;
    end
  end

  // The registers load the beat of the next cycle. Beat 0 is loaded in the
  // last cycle of the slot before, from the position that moves to the output.
  always_comb begin
    if (wrap) begin
      emit        = active_q && !tail_q;
      out_data    = info_q[CODED_W-1:0];
      out_sof     = first_q;
      out_new_set = first_q && new_set_q;
    end else begin
      emit = out_active_q && (next_cycle < out_beats_q) &&
             (!out_tail_q || (next_cycle >= out_parity_q));
      out_data = out_beat_q[1];
      out_sof = 1'b0;
      out_new_set = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_coded_tvalid <= 1'b0;
      m_coded_tdata  <= '0;
      m_coded_tuser  <= '0;
      m_coded_tlast  <= 1'b0;
    end else begin
      m_coded_tvalid <= emit;
      m_coded_tdata <= emit ? out_data : '0;
      m_coded_tuser[USER_SOF] <= emit && out_sof;
      m_coded_tuser[USER_NEWSET] <= emit && out_new_set;
      m_coded_tlast <= emit && !wrap && out_last_q && (next_cycle == out_beats_q - CYCLE_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    status             = '0;
    status.take        = input_status.take;
    status.frame_start = input_status.first;
    status.late_beats  = taken.late;
    status.last_err    = input_status.last_err;
    status.applied     = table_rsp.newest;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic parity_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_done_q <= 1'b0;
    end else if (wrap) begin
      parity_done_q <= 1'b0;
    end else if (exec_q.valid && (exec_q.dst == DST_PARITY)) begin
      parity_done_q <= 1'b1;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_coded_tvalid)
  else $error("coded output valid during reset");

  a_quiet_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |=> !m_coded_tvalid)
  else $error("coded output valid in the first cycle after reset");

  a_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_coded_tvalid |-> (m_coded_tdata == '0) && (m_coded_tuser == '0) && !m_coded_tlast)
  else $error("coded TDATA, TUSER or TLAST set without TVALID");

  a_beat_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_coded_tvalid |-> (cycle_q < out_beats_q) && (out_beats_q <= CYCLE_W'(period_q)))
  else $error("coded beat at slot cycle %0d of %0d beats", cycle_q, out_beats_q);

  a_grid_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cutoff == (cycle_q == CYCLE_W'(period_q - P_W'(2)))) &&
      (wrap == (cycle_q == CYCLE_W'(period_q - P_W'(1)))))
  else $error("cutoff or last-cycle flag off the grid at cycle %0d", cycle_q);

  a_changes_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    changes_q == ((set_w != send_w_q) || (set_p != send_p_q)))
  else $error("W or P change flag behind the sets it compares");

  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n) period_q >= P_W'(P_MIN))
  else $error("encoder period %0d below the minimum", period_q);

  a_frame_fits :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> (slot_beats(
      sent_q, send_quarter_q
  ) <= CYCLE_W'(send_p_q)))
  else
    $error("frame of %0d beats a position at P %0d", slot_beats(sent_q, send_quarter_q), send_p_q);

  a_sent_current :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> sent_q == sent_parity(
      send_pm_q[pos_q[PHASE_SEL_W-1:0]], send_quarter_q
  ))
  else $error("sent parity beats %b not those of position %0d", sent_q, pos_q);

  a_sent_some :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> (sent_q != '0))
  else $error("position %0d sends no parity beat", pos_q);

  a_pick_current :
  assert property (@(posedge clk) disable iff (!rst_n) wrap |-> (pick_q == pick_of(
      sent_q
  )) && (slot_end_q == slot_beats(
      sent_q, send_quarter_q
  )))
  else $error("parity beat order not in place at the slot boundary");

  // Rotations issue in cycles 0 to 7 and land one clock later, so only the
  // last of a slot at P = 8 lands in cycle 0 of the next
  a_rotations_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_q.valid |-> (cycle_q == CYCLE_W'(exec_q.index) + CYCLE_W'(1)) ||
      ((cycle_q == '0) && (exec_q.index == OP_W'(OPS - 1))))
  else $error("parity rotation %0d landed in cycle %0d", exec_q.index, cycle_q);

  a_parity_before_output :
  assert property (@(posedge clk) disable iff (!rst_n) wrap && active_q |-> parity_done_q)
  else $error("position %0d moves to the output before its parity", pos_q);

  a_period_holds_ops :
  assert property (@(posedge clk) disable iff (!rst_n) period_q >= P_W'(OPS))
  else $error("slot of %0d cycles cannot hold the rotations", period_q);

  a_start_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !cont)
  else $error("frame start into a slot that holds a position");

  a_late_on_position :
  assert property (@(posedge clk) disable iff (!rst_n) (taken.late != '0) |-> check.valid)
  else $error("late beats counted outside the cutoff of an information position");

  a_late_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken.late <= LATE_W'(send_quarter_q) + LATE_W'(1))
  else $error("%0d late beats at one cutoff, more than Q", taken.late);

  a_send_j_range :
  assert property (@(posedge clk) disable iff (!rst_n) send_j_q inside {J_W'(J_MIN), J_W'(J_MAX)})
  else $error("frame being sent has J %0d", send_j_q);

  a_info_end_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    send_info_end_q == POS_W'(send_l_q - L_W'(send_j_q)))
  else $error("last information position %0d at L %0d, J %0d", send_info_end_q, send_l_q, send_j_q);

  a_tail_follows_j :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q |-> tail_q == (SPAN_W'(pos_q) + SPAN_W'(send_j_q) > SPAN_W'(send_l_q)))
  else $error("tail flag %b at position %0d of L %0d and J %0d", tail_q, pos_q, send_l_q, send_j_q);

  a_far_sum_only_j4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_q.valid && (exec_q.dst == DST_NEXT3) |-> ($past(
      send_j_q
  ) == J_W'(J_MAX)))
  else $error("rotation into the sum three row blocks ahead at J %0d", $past(send_j_q));

  // At J = 3 the sum three row blocks ahead is cleared by the first row-block
  // sum of the frame and never written after it
  a_far_sum_clear_j3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && (send_j_q != J_W'(J_MAX)) && (!first_q || (cycle_q > CYCLE_W'(1))) |->
      (ahead_q[2] == '0))
  else $error("sum three row blocks ahead not clear at J %0d", send_j_q);

  a_tail_after_info :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && first_q |-> !tail_q && !last_q)
  else $error("first position of a frame flagged as tail or last");

  a_rotate_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_q.valid |-> (rotate_shift_q == {COPIES{exec_q.shift}}) &&
      (rotate_quarter_q == {COPIES{exec_q.quarter}}))
  else $error("rotator copies differ from the rotation they serve");

  a_output_after_parity :
  assert property (@(posedge clk) disable iff (!rst_n) wrap |=> (out_active_q == $past(
      active_q
  )) && (out_first_q == $past(
      first_q
  )))
  else $error("output position not the one whose parity was worked out");
`endif

endmodule
