// =============================================================================
// dmg_slotter.sv : line input, slot grid, cadence checks and staging
// =============================================================================

module dmg_slotter
  import dmg_pkg::*;
#(
    parameter type cfg_t         = dmg_pkg::cfg_t,
    parameter type dec_ctrl_t    = dmg_pkg::dec_ctrl_t,
    parameter type dec_status_t  = dmg_pkg::dec_status_t,
    parameter type grid_t        = dmg_pkg::grid_t,
    parameter type slot_tag_t    = dmg_pkg::slot_tag_t,
    parameter type frame_start_t = dmg_pkg::frame_start_t,
    parameter type commit_t      = dmg_pkg::commit_t
) (
    input logic clk,
    input logic rst_n,

    // Line input
    input logic                   line_valid,
    input logic [     LINE_W-1:0] line_data,
    input logic [LINE_USER_W-1:0] line_user,
    input logic                   line_last,

    // Register file and code table
    input  dec_ctrl_t    ctrl,
    input  cfg_t         applied,
    output dec_status_t  status,
    output frame_start_t frame_start,

    // Slot grid and position tags
    output grid_t     grid,
    output slot_tag_t tag,

    // Commit to the window LLR store
    output commit_t commit
);

  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned LEFT_W = W_W;
  localparam int unsigned STAGES = 2;
  localparam int unsigned COL_BEATS = BEATS / COLS;
  localparam int unsigned COL_BEAT_W = $clog2(COL_BEATS);
  localparam int unsigned MASK_SEL_W = $clog2(PHASES);

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic              stage;
    logic              tail;
    quarter_t          quarter;
  } commit_step_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                   in_valid_q;
  logic [     LINE_W-1:0] in_data_q;
  logic [LINE_USER_W-1:0] in_user_q;
  logic                   in_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_user_q  <= '0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= line_valid;
      in_user_q  <= line_user;
      in_last_q  <= line_last;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      in_data_q <= line_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder state
  // ---------------------------------------------------------------------------
  logic                   idle_q;
  logic                   wait_q;
  logic                   claim_q;
  logic     [ LEFT_W-1:0] left_q;
  ctx_id_t                ctx_next_q;

  logic                   slot_valid_q;
  logic     [  POS_W-1:0] pos_q;
  logic     [PHASE_W-1:0] phase_q;
  logic                   slot_first_q;
  logic                   slot_last_q;
  logic                   slot_tail_q;
  ctx_id_t                frame_ctx_q;
  logic     [    L_W-1:0] frame_l_q;
  logic     [    L_W-1:0] frame_tail_q;
  logic     [    T_W-1:0] frame_t_q;
  quarter_t               frame_quarter_q;
  logic     [ BANK_W-1:0] bank_q;
  logic                   stage_q;
  logic                   flag_q;

  logic                   realign_q;
  logic     [CYCLE_W-1:0] cycle_q;
  logic                   first_q;
  logic                   last_q;

  // ---------------------------------------------------------------------------
  // Start of frame
  // ---------------------------------------------------------------------------
  logic                   sof_beat;
  logic                   line_sof;
  logic                   idle_next;
  logic                   realign_next;
  logic                   take_ready;
  logic                   size_change;
  logic                   grid_start;
  logic                   drop;
  logic                   accept;
  logic                   take;
  logic                   recon_drop;

  assign sof_beat = in_valid_q && in_user_q[USER_SOF];
  assign line_sof = line_valid && line_user[USER_SOF];
  assign take_ready = ctrl.pending_valid && (!ctrl.sync_set || in_user_q[USER_NEWSET] || claim_q);
  assign size_change = (ctrl.pending.w != applied.w) || (ctrl.pending.p != applied.p);

  // First tail position L - J + 1 of a frame that would start with each set
  logic [L_W-1:0] pending_tail;
  logic [L_W-1:0] applied_tail;

  assign pending_tail = ctrl.pending.l - L_W'(tails(ctrl.pending.j));
  assign applied_tail = applied.l - L_W'(tails(applied.j));

  // Z and masks of a frame that starts now, and the masks of the frame
  quarter_t   start_quarter;
  punct_set_t start_pm;
  punct_set_t frame_pm_q;

  assign start_quarter = take ? last_quarter(ctrl.pending.z) : last_quarter(applied.z);
  assign start_pm = take ? ctrl.pending.pm : applied.pm;

  // An idle decoder realigns the grid so that the start of frame is cycle 0.
  // The decision is taken from the line port a clock early, with the idle
  // state and DEC_EN of the next clock, so that the grid registers already
  // hold cycle 0 when the beat reaches the input register.
  assign realign_next = idle_next && ctrl.enable_next && line_sof;
  assign grid_start = !idle_q && !wait_q && ctrl.enable && sof_beat && !slot_valid_q && grid.first;
  assign drop = grid_start && take_ready && size_change;
  assign accept = realign_q || (grid_start && !drop);
  assign take = accept && take_ready;
  assign recon_drop = drop || (wait_q && ctrl.enable && sof_beat);

  // ---------------------------------------------------------------------------
  // Slot grid
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] cycle_next;

  always_comb begin
    grid.cycle = cycle_q;
    grid.first = first_q;
    grid.last  = last_q;
    cycle_next = last_q ? '0 : cycle_q + CYCLE_W'(1);
  end

  // A new P is applied only at a realign, where the next cycle is 1, so the
  // wrap compare may use the set that is applied now.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_q <= 1'b0;
      cycle_q   <= '0;
      first_q   <= 1'b1;
      last_q    <= 1'b0;
    end else begin
      realign_q <= realign_next;
      cycle_q   <= realign_next ? '0 : cycle_next;
      first_q   <= realign_next || (cycle_next == '0);
      last_q    <= !realign_next && (cycle_next == applied.p - P_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Position of the current slot
  // ---------------------------------------------------------------------------
  logic                  cur_valid;
  logic    [  POS_W-1:0] cur_pos;
  logic    [PHASE_W-1:0] cur_phase;
  logic                  cur_first;
  logic                  cur_last;
  logic                  cur_tail;
  ctx_id_t               cur_ctx;
  logic    [ BANK_W-1:0] cur_bank;

  always_comb begin
    cur_valid = accept || slot_valid_q;
    cur_pos   = accept ? '0 : pos_q;
    cur_phase = accept ? '0 : phase_q;
    cur_first = accept || slot_first_q;
    cur_last  = !accept && slot_last_q;
    cur_tail  = !accept && slot_tail_q;
    cur_ctx   = accept ? ctx_next_q : frame_ctx_q;
    cur_bank  = realign_q ? '0 : bank_q;
  end

  // Next slot, stepped from the registers because a slot never ends at an accept
  logic [  POS_W-1:0] next_pos;
  logic [PHASE_W-1:0] next_phase;
  logic [ BANK_W-1:0] next_bank;
  logic               next_last;
  logic               next_tail;

  always_comb begin
    next_pos   = pos_q + POS_W'(1);
    next_phase = (T_W'(phase_q) + T_W'(1) == frame_t_q) ? '0 : phase_q + PHASE_W'(1);
    next_bank  = (bank_q == BANK_W'(NB - 1)) ? '0 : bank_q + BANK_W'(1);
    next_last  = (next_pos == frame_l_q - L_W'(1));
    next_tail  = (next_pos >= frame_tail_q);
  end

  // verilog_format: off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      pos_q        <= '0;
      phase_q      <= '0;
      slot_first_q <= 1'b0;
      slot_last_q  <= 1'b0;
      slot_tail_q  <= 1'b0;
      frame_ctx_q  <= '0;
      frame_l_q    <= CFG_RESET.l;
      frame_tail_q <= CFG_RESET.l - L_W'(tails(CFG_RESET.j));
      frame_t_q    <= CFG_RESET.t;
      frame_quarter_q <= last_quarter(CFG_RESET.z);
      frame_pm_q   <= CFG_RESET.pm;
      ctx_next_q   <= '0;
      bank_q       <= '0;
      stage_q      <= 1'b0;
    end else if (grid.last) begin
      slot_valid_q <= slot_valid_q && !slot_last_q;
      pos_q        <= next_pos;
      phase_q      <= next_phase;
      slot_first_q <= 1'b0;
      slot_last_q  <= next_last;
      slot_tail_q  <= next_tail;
      bank_q       <= next_bank;
      stage_q      <= !stage_q;
    end else if (accept) begin
      slot_valid_q <= 1'b1;
      pos_q        <= '0;
      phase_q      <= '0;
      slot_first_q <= 1'b1;
      slot_last_q  <= 1'b0;
      slot_tail_q  <= 1'b0;
      frame_ctx_q  <= ctx_next_q;
      frame_l_q    <= take ? ctrl.pending.l : applied.l;
      frame_tail_q <= take ? pending_tail : applied_tail;
      frame_t_q    <= take ? ctrl.pending.t : applied.t;
      frame_quarter_q <= start_quarter;
      frame_pm_q   <= start_pm;
      ctx_next_q   <= (ctx_next_q == ctx_id_t'(CONTEXTS - 1)) ? '0 : ctx_next_q + ctx_id_t'(1);
      bank_q       <= cur_bank;
    end
  end
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Sent parity beats of the slot
  // ---------------------------------------------------------------------------
  // The mask follows the position, t mod 4, not the code phase t mod T. It is
  // loaded with the slot, so it holds from cycle 0 of a slot that continues a
  // frame and from cycle 1 of the slot of an accept.
  logic   [MASK_SEL_W-1:0] next_mask_sel;
  punct_t                  slot_sent_q;

  assign next_mask_sel = MASK_SEL_W'(next_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_sent_q <= '0;
    end else if (grid.last) begin
      slot_sent_q <= sent_parity(frame_pm_q[next_mask_sel], frame_quarter_q);
    end else if (accept) begin
      slot_sent_q <= sent_parity(start_pm[0], start_quarter);
    end
  end

  // Parity beat of each parity cycle and the cycle of the last beat, a clock
  // behind the mask and so ready from cycle 2, the first parity cycle at Q = 1
  logic [PARITY_BEATS-1:0][PBEAT_W-1:0] slot_order_q;
  logic [     CYCLE_W-1:0]              slot_final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_order_q <= '0;
      slot_final_q <= '0;
    end else begin
      for (int i = 0; i < PARITY_BEATS; i++) begin
        slot_order_q[i] <= nth_sent(slot_sent_q, PBEAT_W'(i));
      end
      slot_final_q <= slot_beats(slot_sent_q, frame_quarter_q) - CYCLE_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat of the slot cycle
  // ---------------------------------------------------------------------------
  // The quarter register of the frame decides from the accept on. In the
  // accept cycle itself the old value is read, which is harmless because
  // cycles 0 and 1 are information beats 0 and 1 at every Q. The parity
  // order and last cycle are read on parity cycles only, where they hold.
  quarter_t                  slot_quarter;
  logic     [   PBEAT_W-1:0] parity_index;
  logic                      in_beats;
  logic                      parity;
  logic     [COL_BEAT_W-1:0] column_beat;
  logic     [    BEAT_W-1:0] beat;

  always_comb begin
    slot_quarter = frame_quarter_q;
    parity       = (grid.cycle >= parity_beat(slot_quarter));
    parity_index = PBEAT_W'(grid.cycle - parity_beat(slot_quarter));
    in_beats     = !parity || (grid.cycle <= slot_final_q);
    column_beat  = parity ? slot_order_q[parity_index] : COL_BEAT_W'(grid.cycle);
    beat         = {parity, column_beat};
  end

  // ---------------------------------------------------------------------------
  // Cadence checks
  // ---------------------------------------------------------------------------
  logic expected;
  logic last_due;
  logic sof_bad;
  logic staged;
  logic frame_error;
  logic gap_error;
  logic cadence_err;

  always_comb begin
    expected = cur_valid && in_beats && (!cur_tail || parity);
    last_due = cur_last && parity && (grid.cycle == slot_final_q);
    sof_bad = sof_beat && !accept;
    staged = expected && in_valid_q && !sof_bad;

    frame_error = (expected && !in_valid_q) ||
                  (!expected && in_valid_q) ||
                  (expected && sof_bad) ||
                  (expected && in_valid_q && (in_last_q != last_due));

    // Outside a frame, beats are checked only while the grid is live
    gap_error = !idle_q && !wait_q && ctrl.enable && in_valid_q && !(sof_beat && grid.first);

    cadence_err = cur_valid ? frame_error : gap_error;
  end

  // Flag of the current slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q <= 1'b0;
    end else if (grid.last) begin
      flag_q <= 1'b0;
    end else begin
      flag_q <= flag_q || cadence_err;
    end
  end

  // ---------------------------------------------------------------------------
  // Idle and reconfiguration wait
  // ---------------------------------------------------------------------------
  logic drained;

  // Idle at cycle 0 of slot g_last + W + 3
  always_comb begin
    drained   = grid.last && !(cur_valid && cur_last) && (left_q == LEFT_W'(1));
    idle_next = !accept && (idle_q || drained);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
      wait_q <= 1'b0;
      left_q <= '0;
    end else begin
      idle_q <= idle_next;
      if (accept) begin
        left_q <= '0;
      end else begin
        if (drop) begin
          wait_q <= 1'b1;
        end

        if (grid.last) begin
          if (cur_valid && cur_last) begin
            left_q <= applied.w + LEFT_W'(2);
          end else if (left_q == LEFT_W'(1)) begin
            left_q <= '0;
            wait_q <= 1'b0;
          end else if (left_q != '0) begin
            left_q <= left_q - LEFT_W'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claim of the pending set
  // ---------------------------------------------------------------------------
  // A marked start of frame that is dropped, at the W or P change or in the
  // wait for idle, leaves a claim, so the start of frame that later finds the
  // decoder idle takes the set without a mark. Without it that frame would
  // realign the grid on the old W and P.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else if (take) begin
      claim_q <= 1'b0;
    end else if (recon_drop && ctrl.sync_set && in_user_q[USER_NEWSET]) begin
      claim_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tag
  // ---------------------------------------------------------------------------
  slot_tag_t tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (grid.last) begin
      tag_q.strobe  <= 1'b0;
      tag_q.valid   <= cur_valid;
      tag_q.ctx     <= cur_ctx;
      tag_q.pos     <= cur_pos;
      tag_q.phase   <= cur_phase;
      tag_q.first   <= cur_first;
      tag_q.last    <= cur_last;
      tag_q.tail    <= cur_tail;
      tag_q.quarter <= slot_quarter;
      tag_q.sent    <= slot_sent_q;
      tag_q.cadence <= cur_valid && (flag_q || cadence_err);
      tag_q.bank    <= cur_bank;
    end
  end

  always_comb begin
    tag        = tag_q;
    tag.strobe = grid.first;
  end

  // ---------------------------------------------------------------------------
  // Staging buffers
  // ---------------------------------------------------------------------------
  logic [ BEATS-1:0][LINE_W-1:0] stage_data [STAGES];
  logic [STAGES-1:0][ BEATS-1:0] received_q;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar k = 0; k < BEATS; k++) begin : g_beat
      logic [LINE_W-1:0] data_q;

      // No reset on the data, a beat is read only behind its received flag
      always_ff @(posedge clk) begin
        if (staged && (stage_q == 1'(s)) && (beat == BEAT_W'(k))) begin
          data_q <= in_data_q;
        end
      end

      assign stage_data[s][k] = data_q;
    end
  end

  // The flags of the current buffer are cleared at cycle 0, so beats that a
  // smaller Z leaves out read as missing and commit lanes Z and above as 0.
  // A punctured beat has no cycle that writes it, so it commits as 0 too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_q <= '0;
    end else if (grid.first) begin
      received_q[stage_q] <= BEATS'(staged);
    end else if (in_beats) begin
      received_q[stage_q][beat] <= staged;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit at cycle C - 1 of the next slot
  // ---------------------------------------------------------------------------
  commit_step_t commit_step_q[COMMIT_C];

  // verilog_format: off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < COMMIT_C; d++) begin
        commit_step_q[d] <= '0;
      end
    end else begin
      commit_step_q[0].valid   <= cur_valid && grid.last;
      commit_step_q[0].bank    <= cur_bank;
      commit_step_q[0].stage   <= stage_q;
      commit_step_q[0].tail    <= cur_tail;
      commit_step_q[0].quarter <= slot_quarter;
      for (int d = 1; d < COMMIT_C; d++) begin
        commit_step_q[d] <= commit_step_q[d-1];
      end
    end
  end
  // verilog_format: on

  // The bank is decoded a stage ahead, one copy per column and lane run
  if (COMMIT_C != 2) begin : g_commit_check
    $error("the commit bank is decoded one stage before the commit, at cycle C - 1");
  end

  (* keep *)
  bank_hot_t commit_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_hot_q <= '0;
    end else if (commit_step_q[COMMIT_C-2].valid) begin
      commit_hot_q <= bank_hot(commit_step_q[COMMIT_C-2].bank);
    end else begin
      commit_hot_q <= '0;
    end
  end

  // Tail fill of the information column, one flag per quarter of the lanes
  logic [QUARTERS-1:0] commit_fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_fill_q <= '0;
    end else if (commit_step_q[COMMIT_C-2].valid && commit_step_q[COMMIT_C-2].tail) begin
      commit_fill_q <= quarter_mask(commit_step_q[COMMIT_C-2].quarter);
    end else begin
      commit_fill_q <= '0;
    end
  end

  // Buffer read
  logic [BEATS-1:0][LINE_W-1:0] commit_beats;
  logic [BEATS-1:0]             commit_received;

  always_comb begin
    commit_beats    = stage_data[0];
    commit_received = received_q[0];
    foreach (stage_data[s]) begin
      if (commit_step_q[COMMIT_C-1].stage == 1'(s)) begin
        commit_beats    = stage_data[s];
        commit_received = received_q[s];
      end
    end
  end

  always_comb begin
    commit.valid = commit_step_q[COMMIT_C-1].valid;
    commit.bank  = commit_step_q[COMMIT_C-1].bank;
    commit.hot   = commit_hot_q;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        logic        [BEAT_W-1:0] k;
        int unsigned              lane;
        llr_t                     llr;

        k    = BEAT_W'(c * COL_BEATS + n / LANES);
        lane = n % LANES;
        llr  = commit_beats[k][lane*LLR_W+:LLR_W];

        if ((c == 0) && commit_fill_q[n/QUARTER]) begin
          commit.post[c][n] = post_t'(POST_MAX);
        end else if (!commit_received[k]) begin
          commit.post[c][n] = '0;
        end else if (llr == llr_t'(-LLR_MAX - 1)) begin
          commit.post[c][n] = post_t'(-LLR_MAX);
        end else begin
          commit.post[c][n] = post_t'(llr);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status and frame start
  // ---------------------------------------------------------------------------
  always_comb begin
    status             = '0;
    status.take        = take;
    status.frame_start = accept;
    status.cadence_err = cadence_err;
    status.recon_drop  = recon_drop;
    status.idle        = idle_q;
    status.wait_idle   = wait_q;
    status.applied     = applied;

    frame_start.strobe = accept;
    frame_start.ctx    = ctx_next_q;
    frame_start.take   = take;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_cycle_range :
  assert property (@(posedge clk) disable iff (!rst_n) grid.cycle < applied.p)
  else $error("grid cycle %0d not below P %0d", grid.cycle, applied.p);

  a_realign_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    realign_q == (idle_q && ctrl.enable && sof_beat))
  else $error("grid realigned unlike the start of frame in the input register");

  a_accept_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> (grid.cycle == '0) && !slot_valid_q)
  else $error("start of frame accepted at cycle %0d", grid.cycle);

  a_accept_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(accept && recon_drop))
  else $error("start of frame both accepted and dropped");

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ctrl.pending_valid)
  else $error("take without a pending set");

  a_claim_take :
  assert property (@(posedge clk) disable iff (!rst_n) accept && claim_q |-> take)
  else $error("start of frame accepted under a claim without taking the set");

  a_claim_pending :
  assert property (@(posedge clk) disable iff (!rst_n) claim_q |-> ctrl.pending_valid)
  else $error("claim without a pending set");

  a_claim_waits :
  assert property (@(posedge clk) disable iff (!rst_n) claim_q |-> wait_q || idle_q)
  else $error("claim held while the decoder runs");

  a_idle_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !(idle_q && wait_q))
  else $error("idle and waiting for idle at once");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> !slot_valid_q && (left_q == '0))
  else $error("idle with a position in flight");

  a_wait_empty :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q |-> !slot_valid_q)
  else $error("waiting for idle inside a frame");

  a_first_cycle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) grid.first == (grid.cycle == '0))
  else $error("first flag unlike grid cycle %0d", grid.cycle);

  a_slot_end_no_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !(grid.last && (accept || realign_q)))
  else $error("start of frame accepted at the end of a slot");

  // J of the frame in the slots, held for the tail rule
  logic [J_W-1:0] frame_j_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_j_q <= CFG_RESET.j;
    end else if (accept && !grid.last) begin
      frame_j_q <= take ? ctrl.pending.j : applied.j;
    end
  end

  a_frame_j_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid_q |-> (frame_j_q >= J_W'(J_MIN)) && (frame_j_q <= J_W'(J_MAX)))
  else $error("frame J %0d out of range", frame_j_q);

  a_frame_tail_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid_q |-> ((L_W + 1)'(frame_tail_q) + (L_W + 1)'(frame_j_q) ==
                      (L_W + 1)'(frame_l_q) + (L_W + 1)'(1)))
  else $error("first tail position %0d unlike L %0d and J %0d", frame_tail_q, frame_l_q, frame_j_q);

  // Next slot as stepped from the current slot
  logic [  POS_W-1:0] step_pos;
  logic [PHASE_W-1:0] step_phase;
  logic [ BANK_W-1:0] step_bank;

  always_comb begin
    step_pos   = cur_pos + POS_W'(1);
    step_phase = (T_W'(cur_phase) + T_W'(1) == frame_t_q) ? '0 : cur_phase + PHASE_W'(1);
    step_bank  = (cur_bank == BANK_W'(NB - 1)) ? '0 : cur_bank + BANK_W'(1);
  end

  a_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid.last |->
      (next_pos == step_pos) && (next_phase == step_phase) && (next_bank == step_bank) &&
      (next_last == (step_pos == frame_l_q - L_W'(1))) &&
      (next_tail == ((L_W + 1)'(step_pos) + (L_W + 1)'(frame_j_q) - (L_W + 1)'(1) >=
                     (L_W + 1)'(frame_l_q))) &&
      ((slot_valid_q && !slot_last_q) == (cur_valid && !cur_last)))
  else $error("next slot unlike the step from position %0d", cur_pos);

  a_commit_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit.valid |-> (grid.cycle == CYCLE_W'(COMMIT_C - 1)))
  else $error("commit at cycle %0d", grid.cycle);

  // Sent beats, parity order and beat count of the slot from its position
  punct_t                                 sent_model;
  logic   [PARITY_BEATS-1:0][PBEAT_W-1:0] order_model;
  logic   [     CYCLE_W-1:0]              beats_model;

  always_comb begin
    sent_model = sent_parity(frame_pm_q[MASK_SEL_W'(pos_q)], frame_quarter_q);
    for (int i = 0; i < PARITY_BEATS; i++) begin
      order_model[i] = nth_sent(slot_sent_q, PBEAT_W'(i));
    end
    beats_model = slot_beats(slot_sent_q, frame_quarter_q);
  end

  a_beats_fit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q |-> (beats_model <= applied.p))
  else $error("%0d beats of a position do not fit P %0d", beats_model, applied.p);

  a_sent_mask :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q |-> (slot_sent_q == sent_model))
  else $error("sent beats %0h of position %0d unlike its mask", slot_sent_q, pos_q);

  a_parity_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid && parity |->
      (slot_order_q == order_model) && (slot_final_q == beats_model - CYCLE_W'(1)))
  else $error("parity order of sent beats %0h not ready at cycle %0d", slot_sent_q, grid.cycle);

  a_staged_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    staged && parity |-> slot_sent_q[column_beat])
  else $error("punctured parity beat %0d staged at cycle %0d", column_beat, grid.cycle);

  a_punctured_unreceived :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_valid_q && !grid.first |->
      ((received_q[stage_q][BEATS-1:PARITY_BEATS] & ~slot_sent_q) == '0))
  else $error("punctured parity beat received, flags %0h", received_q[stage_q]);

  a_commit_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_fill_q != '0) |-> commit.valid && commit_fill_q[0])
  else $error("tail fill without a commit");

  a_commit_hot :
  assert property (@(posedge clk) disable iff (!rst_n) commit.hot == (commit.valid ? bank_hot(
      commit.bank
  ) : '0))
  else $error("one-hot commit select unlike commit bank %0d", commit.bank);

  a_commit_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> (commit.bank < BANK_W'(NB)))
  else $error("commit bank %0d out of range", commit.bank);

  a_tag_tail_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tag.strobe && tag.valid && tag.last) |-> tag.tail)
  else $error("last position of a frame not a tail position");

  a_tag_first_not_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tag.strobe && tag.valid && tag.first) |-> !tag.tail)
  else $error("first position of a frame flagged as a tail position");

  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(ctx_next_q) < CONTEXTS) && (int'(frame_ctx_q) < CONTEXTS))
  else $error("context %0d or %0d out of range", ctx_next_q, frame_ctx_q);

  a_ctx_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !grid.last |=> (frame_ctx_q == $past(
      ctx_next_q
  )) && (int'(ctx_next_q) == (int'($past(
      ctx_next_q
  )) + 1) % CONTEXTS))
  else $error("context %0d loaded out of turn", frame_ctx_q);

  a_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q |-> (T_W'(phase_q) < frame_t_q))
  else $error("phase %0d not below T %0d", phase_q, frame_t_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
