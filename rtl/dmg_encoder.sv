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
  localparam int unsigned OP_W       = $clog2(TAIL_BEAT);
  localparam int unsigned OPS        = TAIL_BEAT;         // rotations per slot
  localparam int unsigned INFO_BEATS = BEATS - TAIL_BEAT;
  localparam int unsigned SPAN_W     = L_W + 1;

  localparam logic [GAP_W-1:0]   GAP_DONE    = GAP_W'(RESET_GAP - 1);
  localparam logic [SINCE_W-1:0] CHANGE_DONE = SINCE_W'(CHANGE_GAP - 1);
  // verilog_format: on

  typedef logic [M-1:0] column_t;

  // Operand and destination of one rotation
  typedef enum logic [1:0] {
    SRC_INFO   = 2'd0,
    SRC_SIGMA  = 2'd1,
    SRC_PARITY = 2'd2
  } src_e;

  typedef enum logic [2:0] {
    DST_SIGMA  = 3'd0,  // start of the row block of this position
    DST_PARITY = 3'd1,
    DST_NEXT1  = 3'd2,  // row blocks one to three positions ahead
    DST_NEXT2  = 3'd3,
    DST_NEXT3  = 3'd4
  } dst_e;

  typedef struct packed {
    src_e                 src;
    dst_e                 dst;
    logic [$clog2(DL)-1:0] offset;
    logic                 column;
    logic                 inverse;
  } op_t;

  typedef struct packed {
    logic   valid;
    dst_e   dst;
    shift_t shift;
  } exec_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Bit r of the result is bit (r + shift) mod M of the value
  function automatic column_t rotate(input column_t value, input shift_t shift);
    column_t result;
    result = value;
    for (int b = 0; b < SHIFT_W; b++) begin
      if (shift[b]) begin
        result = (result >> (1 << b)) | (result << (M - (1 << b)));
      end
    end
    return result;
  endfunction

  // The eight rotations of a slot, in the order of slot cycles 0 to 7. The
  // inverse shift waits one clock for the sum, and the parity terms wait
  // for the parity.
  function automatic op_t op_of(input logic [OP_W-1:0] index);
    op_t result;
    result = '{src: SRC_INFO, dst: DST_SIGMA, offset: '0, column: 1'b0, inverse: 1'b0};
    case (index)
      3'd0: result = '{src: SRC_INFO, dst: DST_SIGMA, offset: 2'd0, column: 1'b0, inverse: 1'b0};
      3'd1: result = '{src: SRC_INFO, dst: DST_NEXT1, offset: 2'd1, column: 1'b0, inverse: 1'b0};
      3'd2: result = '{src: SRC_SIGMA, dst: DST_PARITY, offset: 2'd0, column: 1'b1, inverse: 1'b1};
      3'd3: result = '{src: SRC_INFO, dst: DST_NEXT2, offset: 2'd2, column: 1'b0, inverse: 1'b0};
      3'd4: result = '{src: SRC_PARITY, dst: DST_NEXT1, offset: 2'd1, column: 1'b1, inverse: 1'b0};
      3'd5: result = '{src: SRC_PARITY, dst: DST_NEXT2, offset: 2'd2, column: 1'b1, inverse: 1'b0};
      3'd6: result = '{src: SRC_INFO, dst: DST_NEXT3, offset: 2'd3, column: 1'b0, inverse: 1'b0};
      default: result = '{src: SRC_PARITY, dst: DST_NEXT3, offset: 2'd3, column: 1'b1, inverse: 1'b0};
    endcase
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  enc_cut_t                   cut;
  enc_take_t                  taken;
  enc_input_t                 input_status;

  logic       [  CYCLE_W-1:0] cycle_q;
  logic       [  CYCLE_W-1:0] next_cycle;
  logic       [      P_W-1:0] period_q;
  logic       [      P_W-1:0] period_next_q;
  logic       [    GAP_W-1:0] gap_q;
  logic       [  SINCE_W-1:0] since_end_q;
  logic                       cutoff;
  logic                       wrap;

  // Position of the slot, updated at the cutoff for the next slot
  logic                       active_q;
  logic       [    POS_W-1:0] pos_q;
  logic       [  PHASE_W-1:0] phase_q;
  logic                       first_q;
  logic                       tail_q;
  logic                       last_q;
  logic                       new_set_q;

  // Frame being sent
  logic       [      L_W-1:0] send_l_q;
  logic       [      W_W-1:0] send_w_q;
  logic       [      P_W-1:0] send_p_q;

  logic       [      W_W-1:0] set_w;
  logic       [      P_W-1:0] set_p;
  logic       [      L_W-1:0] set_l;
  logic                       cont;
  logic                       start;
  logic                       changes;
  logic       [    POS_W-1:0] pos_next;
  logic       [      L_W-1:0] l_next;
  logic       [  PHASE_W-1:0] phase_step;
  logic                       tail_next;
  logic                       last_next;

  // Parity datapath
  column_t                    info_q;
  column_t                    sigma_q;
  column_t                    parity_q;
  column_t    [       DL-2:0] ahead_q;
  op_t                        op;
  logic                       op_issue;
  exec_t                      exec_q;
  column_t                    operand_q;
  column_t                    rotated;

  logic                       emit;
  logic       [   CODED_W-1:0] beat_data;

  // ---------------------------------------------------------------------------
  // Information input
  // ---------------------------------------------------------------------------
  dmg_enc_input #(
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
      .frame_l      (table_rsp.newest.l),
      .cut          (cut),
      .taken        (taken),
      .status       (input_status)
  );

  // ---------------------------------------------------------------------------
  // Slot grid
  // ---------------------------------------------------------------------------
  assign cutoff     = (cycle_q == CYCLE_W'(period_q - P_W'(2)));
  assign wrap       = (cycle_q == CYCLE_W'(period_q - P_W'(1)));
  assign next_cycle = wrap ? '0 : cycle_q + CYCLE_W'(1);

  // The empty-slot counts belong to the slot that the cutoff decides, one
  // ahead of the slot that holds them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      period_q    <= CFG_RESET.p;
      gap_q       <= '0;
      since_end_q <= SINCE_W'(1);
    end else if (wrap) begin
      cycle_q  <= '0;
      period_q <= period_next_q;
      if (gap_q != GAP_DONE) begin
        gap_q <= gap_q + GAP_W'(1);
      end
      if (active_q && last_q) begin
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
  // A frame may take its set in the clock of the cutoff that starts it.
  assign set_w   = input_status.take ? ctrl.pending.w : table_rsp.newest.w;
  assign set_p   = input_status.take ? ctrl.pending.p : table_rsp.newest.p;
  assign set_l   = input_status.take ? ctrl.pending.l : table_rsp.newest.l;
  assign changes = (set_w != send_w_q) || (set_p != send_p_q);

  always_comb begin
    cont  = active_q && !last_q;
    start = cutoff && !cont && input_status.waiting && input_status.ready &&
            (gap_q == GAP_DONE) && (!changes || (since_end_q == CHANGE_DONE));

    phase_step = (T_W'(phase_q) + T_W'(1) == table_rsp.send_t) ? '0 : phase_q + PHASE_W'(1);
    pos_next   = start ? '0 : pos_q + POS_W'(1);
    l_next     = start ? set_l : send_l_q;
    tail_next  = (SPAN_W'(pos_next) + SPAN_W'(TAILS) >= SPAN_W'(l_next));
    last_next  = (SPAN_W'(pos_next) + SPAN_W'(1) == SPAN_W'(l_next));

    cut        = '0;
    cut.valid  = cutoff && (cont || start);
    cut.start  = start;
    cut.info   = !tail_next;
    cut.pos    = pos_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      pos_q         <= '0;
      phase_q       <= '0;
      first_q       <= 1'b0;
      tail_q        <= 1'b0;
      last_q        <= 1'b0;
      new_set_q     <= 1'b0;
      send_l_q      <= CFG_RESET.l;
      send_w_q      <= CFG_RESET.w;
      send_p_q      <= CFG_RESET.p;
      period_next_q <= CFG_RESET.p;
    end else if (cutoff) begin
      active_q <= cont || start;
      if (cont || start) begin
        pos_q     <= pos_next;
        phase_q   <= start ? '0 : phase_step;
        first_q   <= start;
        tail_q    <= tail_next;
        last_q    <= last_next;
        new_set_q <= start && input_status.took;
      end
      if (start) begin
        send_l_q      <= set_l;
        send_w_q      <= set_w;
        send_p_q      <= set_p;
        period_next_q <= set_p;
      end
    end
  end

  always_comb begin
    table_req         = '0;
    table_req.take    = input_status.take;
    table_req.start   = start;
    table_req.phase   = phase_q;
    table_req.pending = ctrl.pending;
  end

  // ---------------------------------------------------------------------------
  // Parity
  // ---------------------------------------------------------------------------
  // One rotator serves the slot. Cycles 0 to 7 pick an operand and a shift,
  // the next clock rotates it and adds it to its row-block sum, so the parity
  // is ready after cycle 3 and the sums of the next three row blocks after
  // cycle 8, well before the next cutoff at cycle P-2.
  always_ff @(posedge clk) begin
    if (cutoff && cut.valid) begin
      info_q <= cut.info ? taken.info : '0;
    end
  end

  assign op       = op_of(cycle_q[OP_W-1:0]);
  assign op_issue = active_q && (cycle_q < CYCLE_W'(OPS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_q <= '0;
    end else begin
      exec_q.valid <= op_issue;
      exec_q.dst   <= op.dst;
      exec_q.shift <= op.inverse ? shift_t'(-table_rsp.row[op.offset][op.column])
                                 : table_rsp.row[op.offset][op.column];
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

  assign rotated = rotate(operand_q, exec_q.shift);

  // The sum of a frame's first row block starts from zero, and the sums
  // ahead are cleared with it, because they still hold the previous frame.
  always_ff @(posedge clk) begin
    if (exec_q.valid) begin
      case (exec_q.dst)
        DST_SIGMA: begin
          sigma_q    <= (first_q ? '0 : ahead_q[0]) ^ rotated;
          ahead_q[0] <= first_q ? '0 : ahead_q[1];
          ahead_q[1] <= first_q ? '0 : ahead_q[2];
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
  // The registers load the beat of the next cycle, whose slot the cutoff has
  // already decided.
  always_comb begin
    emit = active_q && (next_cycle < CYCLE_W'(BEATS)) &&
           (!tail_q || (next_cycle >= CYCLE_W'(TAIL_BEAT)));
    if (next_cycle < CYCLE_W'(INFO_BEATS)) begin
      beat_data = info_q[next_cycle[OP_W-1:0]*CODED_W+:CODED_W];
    end else begin
      beat_data = parity_q[next_cycle[OP_W-1:0]*CODED_W+:CODED_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_coded_tvalid <= 1'b0;
      m_coded_tdata  <= '0;
      m_coded_tuser  <= '0;
      m_coded_tlast  <= 1'b0;
    end else begin
      m_coded_tvalid                <= emit;
      m_coded_tdata                 <= emit ? beat_data : '0;
      m_coded_tuser[USER_SOF]       <= emit && first_q && (next_cycle == '0);
      m_coded_tuser[USER_NEWSET]    <= emit && first_q && new_set_q && (next_cycle == '0);
      m_coded_tlast                 <= emit && last_q && (next_cycle == CYCLE_W'(BEATS - 1));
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
    m_coded_tvalid |-> (cycle_q < CYCLE_W'(BEATS)))
  else $error("coded beat at slot cycle %0d", cycle_q);

  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (period_q >= P_W'(P_MIN)) && (period_next_q >= P_W'(P_MIN)))
  else $error("encoder period %0d below the minimum", period_q);

  a_rotations_before_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_q.valid |-> !cutoff && !wrap && (cycle_q <= CYCLE_W'(OPS)))
  else $error("parity rotation outside cycles 1 to 8 of its slot");

  a_start_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !cont)
  else $error("frame start into a slot that holds a position");

  a_late_on_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (taken.late != '0) |-> cut.valid && !cut.start && cut.info)
  else $error("late beats counted outside the cutoff of an information position");

  a_late_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken.late <= LATE_W'(HD_BEATS))
  else $error("more than four late beats at one cutoff");

  a_tail_after_info :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && first_q |-> !tail_q && !last_q)
  else $error("first position of a frame flagged as tail or last");
`endif

endmodule
