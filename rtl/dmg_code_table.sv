// =============================================================================
// dmg_code_table.sv : applied set, frame contexts and edge lookup
// =============================================================================

module dmg_code_table
  import dmg_pkg::*;
#(
    parameter type cfg_t         = dmg_pkg::cfg_t,
    parameter type ctx_t         = dmg_pkg::ctx_t,
    parameter type frame_start_t = dmg_pkg::frame_start_t,
    parameter type issue_req_t   = dmg_pkg::issue_req_t,
    parameter type issue_t       = dmg_pkg::issue_t,
    parameter type group_hot_t   = dmg_pkg::group_hot_t,
    parameter type exit_req_t    = dmg_pkg::exit_req_t,
    parameter type query_edges_t = dmg_pkg::query_edges_t,
    parameter type enc_req_t     = dmg_pkg::enc_table_req_t,
    parameter type enc_rsp_t     = dmg_pkg::enc_table_rsp_t,
    parameter bit  ENCODER       = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Frame start from the slotter, pending set from the register file
    input frame_start_t frame_start,
    input cfg_t         pending,

    // Applied set and context iterations
    output cfg_t                         applied,
    output logic [CONTEXTS-1:0][I_W-1:0] ctx_iter,

    // Issue, registered, with the select decoded for the store read. A
    // request of a frame with early stopping is skipped while its skip is high.
    input  issue_req_t [R-1:0] issue_req,
    input  logic       [R-1:0] skip,
    output issue_t     [R-1:0] issue,
    output group_hot_t [R-1:0] issue_hot,
    output logic       [R-1:0] skipped,

    // Syndrome query of the exit unit, combinational, reads ctx, pos and phase
    /* verilator lint_off UNUSEDSIGNAL */
    input  exit_req_t    query_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output query_edges_t query_edges,

    // Encoder context and shift lookup, tied off without the encoder
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_req_t enc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output enc_rsp_t enc_rsp
);

  localparam int unsigned OFFSET_W = $clog2(DL);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned E_W = PHASE_W + 2;

  if ((GROUPS != DL) || (NB % GROUPS != 0) || ((GROUPS & (GROUPS - 1)) != 0)) begin : g_bank_check
    $error("banks must split into DL groups of a power of two");
  end

  // ---------------------------------------------------------------------------
  // Edge of a row block
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_t context_of(input cfg_t set);
    ctx_t result;

    result.es     = set.es;
    result.shifts = set.shifts;
    result.z      = set.z;
    result.j      = set.j;
    result.t      = set.t;
    result.l      = set.l;
    result.i      = set.i;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Column c of position pos - offset in the row block of position pos
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic edge_t edge_of(input ctx_t frame, input logic [POS_W-1:0] pos,
                                    input logic [PHASE_W-1:0] phase,
                                    input logic [OFFSET_W-1:0] offset, input int unsigned column);
    edge_t                 result;
    logic signed [E_W-1:0] e;
    logic        [L_W+1:0] reach;
    logic        [L_W+1:0] tail_start;

    // (phase - offset) mod T, with T at least 1
    e = signed'(E_W'(phase)) - signed'(E_W'(offset));
    for (int n = 1; n < DL; n++) begin
      if (e < 0) begin
        e = e + signed'(E_W'(frame.t));
      end
    end

    // Position pos - offset is a tail when pos - offset + J - 1 >= L
    reach          = (L_W + 2)'(pos) + (L_W + 2)'(frame.j) - (L_W + 2)'(1);
    tail_start     = (L_W + 2)'(frame.l) + (L_W + 2)'(offset);

    result.present = (pos >= POS_W'(offset)) && (J_W'(offset) < frame.j);
    result.pinned  = (column == 0) && result.present && (reach >= tail_start);
    result.shift   = frame.shifts[e[PHASE_W-1:0]][offset][column];
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift of every column and offset, by the phase of the row block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic table_t row_shifts(input ctx_t frame);
    table_t result;

    for (int e = 0; e < T_MAX; e++) begin
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          result[e][j][c] = edge_of(frame, '0, PHASE_W'(e), OFFSET_W'(j), c).shift;
        end
      end
    end
    return result;
  endfunction

  // Offsets that a row block of the frame joins
  function automatic logic [DL-1:0] present_offsets(input ctx_t frame);
    logic [DL-1:0] result;

    for (int j = 0; j < DL; j++) begin
      result[j] = (J_W'(j) < frame.j);
    end
    return result;
  endfunction

  // First pos + DL - 1 of a row block whose offset j is pinned. J is folded
  // in here, so the issue compares against a constant reach.
  function automatic logic [DL-1:0][L_W+1:0] tail_starts(input ctx_t frame);
    logic [DL-1:0][L_W+1:0] result;

    for (int j = 0; j < DL; j++) begin
      result[j] = (L_W + 2)'(frame.l) + (L_W + 2)'(j) + (L_W + 2)'(DL) - (L_W + 2)'(frame.j);
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Applied set and frame contexts
  // ---------------------------------------------------------------------------
  cfg_t applied_q;
  ctx_t context_q [CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= CFG_RESET;
      for (int x = 0; x < CONTEXTS; x++) begin
        context_q[x] <= context_of(CFG_RESET);
      end
    end else if (frame_start.strobe) begin
      if (frame_start.take) begin
        applied_q                  <= pending;
        context_q[frame_start.ctx] <= context_of(pending);
      end else begin
        context_q[frame_start.ctx] <= context_of(applied_q);
      end
    end
  end

  assign applied = applied_q;

  logic [CONTEXTS-1:0] ctx_stop;

  always_comb begin
    for (int x = 0; x < CONTEXTS; x++) begin
      ctx_iter[x] = context_q[x].i;
      ctx_stop[x] = context_q[x].es;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue lookup tables
  // ---------------------------------------------------------------------------
  // Each context is rearranged a clock after it loads into shifts by the phase
  // of the row block, the offsets it joins and the first reach of every
  // offset, so an issue reads registers through one select. A context loads
  // at a start of frame and its first issue comes a slot later.
  localparam int unsigned REACH_W = L_W + 2;

  table_t                         row_shifts_q[CONTEXTS];
  logic     [DL-1:0]              present_q   [CONTEXTS];
  logic     [DL-1:0][REACH_W-1:0] tail_start_q[CONTEXTS];
  quarter_t                       quarter_q   [CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < CONTEXTS; x++) begin
        row_shifts_q[x] <= row_shifts(context_of(CFG_RESET));
        present_q[x]    <= present_offsets(context_of(CFG_RESET));
        tail_start_q[x] <= tail_starts(context_of(CFG_RESET));
        quarter_q[x]    <= last_quarter(CFG_RESET.z);
      end
    end else begin
      for (int x = 0; x < CONTEXTS; x++) begin
        row_shifts_q[x] <= row_shifts(context_q[x]);
        present_q[x]    <= present_offsets(context_q[x]);
        tail_start_q[x] <= tail_starts(context_q[x]);
        quarter_q[x]    <= last_quarter(context_q[x].z);
      end
    end
  end

  // Column c of position pos - offset in the row block of position pos, from
  // the lookup registers of context x
  function automatic edge_t table_edge(
      input ctx_id_t x, input logic [POS_W-1:0] pos, input logic [PHASE_W-1:0] phase,
      input logic [OFFSET_W-1:0] offset, input int unsigned column);
    edge_t               result;
    logic  [REACH_W-1:0] reach;

    reach          = REACH_W'(pos) + REACH_W'(DL - 1);
    result.present = (pos >= POS_W'(offset)) && present_q[x][offset];
    result.pinned  = (column == 0) && result.present && (reach >= tail_start_q[x][offset]);
    result.shift   = row_shifts_q[x][phase][offset][column];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue edges
  // ---------------------------------------------------------------------------
  // One lookup for each row processor, from the same lookup registers. The
  // edges of every offset are looked up and selected by context first, and the
  // group offsets, decoded from the bank a clock earlier, rotate them last.
  logic   [R-1:0][GROUPS-1:0][OFFSET_W-1:0] group_offset;
  issue_t [R-1:0]                           issue_next;

  for (genvar p = 0; p < R; p++) begin : g_issue
    logic        [  GROUPS-1:0][BANK_W-1:0]           group_bank;
    edge_t       [CONTEXTS-1:0][    DL-1:0][COLS-1:0] context_row;
    edge_t       [      DL-1:0][  COLS-1:0]           row_edge;
    qsn_amount_t [      DL-1:0][  COLS-1:0]           row_forward;
    quarter_t                                         quarter;
    logic                                             stop;
    logic                                             load;
    issue_t                                           issue_q;
    logic                                             skipped_q;

    always_comb begin
      issue_next[p]       = '0;
      issue_next[p].valid = issue_req[p].valid;
      issue_next[p].first = issue_req[p].first;
      issue_next[p].entry = issue_req[p].entry;
      for (int x = 0; x < CONTEXTS; x++) begin
        if (issue_req[p].ctx == ctx_id_t'(x)) begin
          issue_next[p].quarter = quarter_q[x];
        end
      end
      quarter  = issue_next[p].quarter;

      // Every context is looked up and the context of the issue selects
      row_edge = '0;
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int x = 0; x < CONTEXTS; x++) begin
            context_row[x][j][c] =
                table_edge(ctx_id_t'(x), issue_req[p].pos, issue_req[p].phase, OFFSET_W'(j), c);
          end
          for (int x = 0; x < CONTEXTS; x++) begin
            if (issue_req[p].ctx == ctx_id_t'(x)) begin
              row_edge[j][c] = context_row[x][j][c];
            end
          end

          // Forward amounts, which the row processor's networks take from flops
          // verilog_format: off
          row_forward[j][c] = qsn_amount(row_edge[j][c].shift, quarter,
                                         1'b0);
          // verilog_format: on
        end
      end

      for (int k = 0; k < GROUPS; k++) begin
        // Offset j of the position that sits in bank group k
        group_offset[p][k] = issue_req[p].bank[GROUP_W-1:0] - GROUP_W'(k);

        if (issue_req[p].bank >= BANK_W'(group_offset[p][k])) begin
          group_bank[k] = issue_req[p].bank - BANK_W'(group_offset[p][k]);
        end else begin
          group_bank[k] = issue_req[p].bank + BANK_W'(NB) - BANK_W'(group_offset[p][k]);
        end

        issue_next[p].sel[k] = GSEL_W'(group_bank[k] >> GROUP_W);

        // Rotation by the one-hot offset of the group
        for (int j = 0; j < DL; j++) begin
          for (int c = 0; c < COLS; c++) begin
            if (issue_req[p].offset_hot[k][j]) begin
              issue_next[p].edges[k][c]   = issue_next[p].edges[k][c] | row_edge[j][c];
              issue_next[p].forward[k][c] = issue_next[p].forward[k][c] | row_forward[j][c];
            end
          end
        end
      end
    end

    // Skip of the settle unit. A skipped issue leaves every field in place, so
    // the stores and the datapath behind them see a bubble.
    always_comb begin
      stop = 1'b0;
      for (int x = 0; x < CONTEXTS; x++) begin
        if (issue_req[p].ctx == ctx_id_t'(x)) begin
          stop = ctx_stop[x];
        end
      end
      load = issue_req[p].valid && !(skip[p] && stop);
    end

    // Each lane run of the store reads its own copy of the select
    (* keep *)
    group_hot_t issue_hot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_q     <= '0;
        issue_hot_q <= group_hot('0);
        skipped_q   <= 1'b0;
      end else begin
        issue_q.valid <= load;
        skipped_q     <= issue_req[p].valid && skip[p] && stop;
        if (load) begin
          issue_q     <= issue_next[p];
          issue_hot_q <= group_hot(issue_next[p].sel);
        end
      end
    end

    assign issue[p]     = issue_q;
    assign issue_hot[p] = issue_hot_q;
    assign skipped[p]   = skipped_q;
  end

  // ---------------------------------------------------------------------------
  // Query edges
  // ---------------------------------------------------------------------------
  // The query reads the issue lookup tables, whose row of the exiting
  // position's phase holds the shifts of its row block.
  always_comb begin
    query_edges = '0;
    for (int x = 0; x < CONTEXTS; x++) begin
      if (query_req.ctx == ctx_id_t'(x)) begin
        for (int j = 0; j < DL; j++) begin
          for (int c = 0; c < COLS; c++) begin
            query_edges[j][c] =
                table_edge(ctx_id_t'(x), query_req.pos, query_req.phase, OFFSET_W'(j), c);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Encoder context
  // ---------------------------------------------------------------------------
  // A frame starts no earlier than the clock after its take, and a take in
  // the clock of a start belongs to the next frame, so a start loads the
  // newest set as it was before that clock. The row of a start comes from
  // that set too, because the first rotation of the frame follows at once.
  if (ENCODER) begin : g_encoder
    cfg_t               newest_q;
    table_t             send_shifts_q;
    logic     [T_W-1:0] send_t_q;
    enc_row_t           row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        newest_q      <= CFG_RESET;
        send_shifts_q <= CFG_RESET.shifts;
        send_t_q      <= CFG_RESET.t;
        row_q         <= '0;
      end else begin
        if (enc_req.take) begin
          newest_q <= enc_req.pending;
        end
        if (enc_req.start) begin
          send_shifts_q <= newest_q.shifts;
          send_t_q      <= newest_q.t;
        end
        row_q <= enc_req.start ? newest_q.shifts[enc_req.phase] : send_shifts_q[enc_req.phase];
      end
    end

    always_comb begin
      enc_rsp        = '0;
      enc_rsp.newest = newest_q;
      enc_rsp.send_t = send_t_q;
      enc_rsp.row    = row_q;
    end
  end else begin : g_no_encoder
    assign enc_rsp = '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  logic [W_W-1:0] pending_spacing;
  logic [W_W-1:0] pending_steps;

  assign pending_spacing = spacing(pending.w);
  assign pending_steps   = steps(pending.w);

  a_take_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_start.strobe && frame_start.take) |->
      (pending.w >= W_W'(W_MIN)) && (pending.w <= W_W'(W_MAX)) &&
      (pending.i >= I_W'(1)) && (pending.i <= I_W'(I_MAX)) &&
      (pending.p >= P_W'(P_MIN)) &&
      (pending.l >= L_W'(L_MIN)) && (pending.l <= L_W'(L_MAX)) &&
      (pending.t >= T_W'(1)) && (pending.t <= T_W'(T_MAX)) &&
      (pending.j >= J_W'(J_MIN)) && (pending.j <= J_W'(J_MAX)) &&
      z_valid(
      pending.z
  ) && shifts_below(
      pending.shifts, pending.t, pending.j, pending.z
  ))
  else $error("taken set out of range");

  // Every phase sends a parity beat, and the slot holds 3Q cycles and the
  // beats of every phase, for the decoder and the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic take_beats_fit(input cfg_t set);
    /* verilator lint_on UNUSEDSIGNAL */
    quarter_t quarter;
    punct_t   sent;
    logic     result;

    quarter = last_quarter(set.z);
    result  = (int'(parity_beat(quarter)) + int'(quarter) + 1 <= int'(set.p));
    for (int e = 0; e < PHASES; e++) begin
      sent = sent_parity(set.pm[e], quarter);
      if ((sent == '0) || (int'(slot_beats(sent, quarter)) > int'(set.p))) begin
        result = 1'b0;
      end
    end
    return result;
  endfunction

  a_take_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (frame_start.strobe && frame_start.take) |->
      ((int'(pending.i) - 1) * int'(pending_spacing) + int'(pending_steps) <= int'(pending.p)) &&
      ((int'(pending.i) - 1) * int'(pending_spacing) + int'(D) <= int'(pending.p) - 1) &&
      take_beats_fit(
      pending
  ))
  else $error("taken set does not fit the slot");

  for (genvar p = 0; p < R; p++) begin : g_check_issue
    logic [GROUP_W-1:0] group_of_newest_q;

    always_ff @(posedge clk) begin
      group_of_newest_q <= issue_req[p].bank[GROUP_W-1:0];
    end

    a_issue_bank_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (issue_req[p].bank < BANK_W'(NB)))
    else $error("issue bank %0d out of range", issue_req[p].bank);

    a_issue_ctx_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (int'(issue_req[p].ctx) < CONTEXTS))
    else $error("issue context %0d out of range", issue_req[p].ctx);

    // Issue edges looked up from the context, against the tables
    ctx_t   issue_ctx;
    issue_t issue_ref;

    always_comb begin
      issue_ctx = context_q[issue_req[p].ctx];
      issue_ref = issue_next[p];
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          issue_ref.edges[k][c] =
              edge_of(issue_ctx, issue_req[p].pos, issue_req[p].phase, group_offset[p][k], c);
          issue_ref.forward[k][c] =
              qsn_amount(issue_ref.edges[k][c].shift, last_quarter(issue_ctx.z), 1'b0);
        end
      end
    end

    // Group k holds the position of offset (bank - k) mod DL
    logic [GROUPS-1:0][DL-1:0] offset_ref;

    always_comb begin
      offset_ref = '0;
      for (int k = 0; k < GROUPS; k++) begin
        for (int j = 0; j < DL; j++) begin
          if ((int'(issue_req[p].bank) - k - j) % DL == 0) begin
            offset_ref[k][j] = 1'b1;
          end
        end
      end
    end

    a_issue_offsets :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (issue_req[p].offset_hot == offset_ref))
    else $error("group offsets of processor %0d unlike bank %0d", p, issue_req[p].bank);

    a_issue_tables_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |->
        (row_shifts_q[issue_req[p].ctx] == row_shifts(
        issue_ctx
    )) && (present_q[issue_req[p].ctx] == present_offsets(
        issue_ctx
    )) && (tail_start_q[issue_req[p].ctx] == tail_starts(
        issue_ctx
    )) && (quarter_q[issue_req[p].ctx] == last_quarter(
        issue_ctx.z
    )))
    else $error("issue lookup tables of context %0d not current", issue_req[p].ctx);

    a_issue_edges :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (issue_next[p] == issue_ref))
    else
      $error("issue edges of processor %0d unlike the edges of context %0d", p, issue_req[p].ctx);

    a_issue_phase_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (T_W'(issue_req[p].phase) < issue_ctx.t))
    else $error("issue phase %0d not below T %0d", issue_req[p].phase, issue_ctx.t);

    a_issue_quarter :
    assert property (@(posedge clk) disable iff (!rst_n) issue_req[p].valid |-> z_valid(
        issue_ctx.z
    ) && (issue_next[p].quarter == last_quarter(
        issue_ctx.z
    )))
    else
      $error(
          "issue quarter %0d unlike Z %0d of context %0d",
          issue_next[p].quarter,
          issue_ctx.z,
          issue_req[p].ctx
      );

    for (genvar k = 0; k < GROUPS; k++) begin : g_check_issue_shift
      for (genvar c = 0; c < COLS; c++) begin : g_check_col
        a_issue_shift_below_z :
        assert property (@(posedge clk) disable iff (!rst_n)
          issue_req[p].valid && issue_next[p].edges[k][c].present |->
            (Z_W'(issue_next[p].edges[k][c].shift) < issue_ctx.z))
        else
          $error("issue shift %0d not below Z %0d", issue_next[p].edges[k][c].shift, issue_ctx.z);
      end
    end

    // Every request becomes one issue or one skip, a skip only of a frame
    // with early stopping, and a register without a valid issue holds
    logic       request_q;
    ctx_id_t    request_ctx_q;
    issue_t     held_q;
    group_hot_t held_hot_q;
    issue_t     issue_fields;
    issue_t     held_fields;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_q     <= 1'b0;
        request_ctx_q <= '0;
        held_q        <= '0;
        held_hot_q    <= group_hot('0);
      end else begin
        request_q     <= issue_req[p].valid;
        request_ctx_q <= issue_req[p].ctx;
        held_q        <= issue[p];
        held_hot_q    <= issue_hot[p];
      end
    end

    always_comb begin
      issue_fields       = issue[p];
      issue_fields.valid = 1'b0;
      held_fields        = held_q;
      held_fields.valid  = 1'b0;
    end

    a_issue_or_skip :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue[p].valid || skipped[p]) == request_q && !(issue[p].valid && skipped[p]))
    else $error("request of processor %0d neither issued nor skipped once", p);

    a_skip_stop :
    assert property (@(posedge clk) disable iff (!rst_n) skipped[p] |-> context_q[request_ctx_q].es)
    else $error("issue of context %0d skipped without early stopping", request_ctx_q);

    a_issue_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !issue[p].valid |-> (issue_fields == held_fields) && (issue_hot[p] == held_hot_q))
    else $error("issue register of processor %0d changed without a valid issue", p);

    a_issue_newest_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue[p].valid |-> issue[p].edges[group_of_newest_q][1].present)
    else $error("newest position of an issue of processor %0d is absent", p);

    a_issue_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue[p].valid |-> (issue_hot[p] == group_hot(
        issue[p].sel
    )))
    else $error("select copies of processor %0d unlike its select", p);
  end

  // Query edges looked up from the context, against the tables
  ctx_t         query_ctx;
  query_edges_t query_ref;

  always_comb begin
    query_ctx = context_q[query_req.ctx];
    for (int j = 0; j < DL; j++) begin
      for (int c = 0; c < COLS; c++) begin
        query_ref[j][c] = edge_of(query_ctx, query_req.pos, query_req.phase, OFFSET_W'(j), c);
      end
    end
  end

  a_query_tables_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    query_req.valid |->
      (row_shifts_q[query_req.ctx] == row_shifts(
      query_ctx
  )) && (present_q[query_req.ctx] == present_offsets(
      query_ctx
  )) && (tail_start_q[query_req.ctx] == tail_starts(
      query_ctx
  )) && (quarter_q[query_req.ctx] == last_quarter(
      query_ctx.z
  )))
  else $error("query lookup tables of context %0d not current", query_req.ctx);

  a_query_edges :
  assert property (@(posedge clk) disable iff (!rst_n)
    query_req.valid |-> (query_edges == query_ref))
  else $error("query edges unlike the edges of context %0d", query_req.ctx);

  a_query_phase_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    query_req.valid |-> (T_W'(query_req.phase) < query_ctx.t))
  else $error("query phase %0d not below T %0d", query_req.phase, query_ctx.t);

  // Row block t joins positions t - J + 1 to t of its own frame, and the
  // information column of positions L - J + 1 to L - 1 is pinned
  for (genvar j = 0; j < DL; j++) begin : g_check_query
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      a_query_present :
      assert property (@(posedge clk) disable iff (!rst_n)
        query_req.valid |->
          (query_edges[j][c].present == ((int'(query_req.pos) >= j) && (j < int'(query_ctx.j)))) &&
          (query_edges[j][c].pinned == ((c == 0) && query_edges[j][c].present &&
            (int'(query_req.pos) - j >= int'(query_ctx.l) - int'(query_ctx.j) + 1))))
      else
        $error(
            "query edge %0d/%0d of row block %0d unlike J %0d", j, c, query_req.pos, query_ctx.j
        );
    end
  end

  for (genvar j = 0; j < DL; j++) begin : g_check_query_shift
    for (genvar c = 0; c < COLS; c++) begin : g_check_col
      a_query_shift_below_z :
      assert property (@(posedge clk) disable iff (!rst_n)
        query_req.valid && query_edges[j][c].present |->
          z_valid(
          query_ctx.z
      ) && (Z_W'(query_edges[j][c].shift) < query_ctx.z))
      else $error("query shift %0d not below Z %0d", query_edges[j][c].shift, query_ctx.z);
    end
  end

  a_query_j_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    query_req.valid |-> (query_ctx.j >= J_W'(J_MIN)) && (query_ctx.j <= J_W'(J_MAX)))
  else $error("query J %0d out of range", query_ctx.j);

  if (ENCODER) begin : g_check_encoder
    a_enc_phase_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      !enc_req.start |-> (T_W'(enc_req.phase) < enc_rsp.send_t))
    else $error("encoder phase %0d not below T %0d", enc_req.phase, enc_rsp.send_t);

    a_enc_take_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      enc_req.take |-> (enc_req.pending.t >= T_W'(1)) && (enc_req.pending.t <= T_W'(T_MAX)) &&
        (enc_req.pending.l >= L_W'(L_MIN)) && (enc_req.pending.l <= L_W'(L_MAX)) &&
        (enc_req.pending.j >= J_W'(J_MIN)) && (enc_req.pending.j <= J_W'(J_MAX)) &&
        (enc_req.pending.p >= P_W'(P_MIN)) && z_valid(
        enc_req.pending.z
    ) && shifts_below(
        enc_req.pending.shifts, enc_req.pending.t, enc_req.pending.j, enc_req.pending.z
    ) && take_beats_fit(
        enc_req.pending
    ))
    else $error("encoder took a set out of range");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
