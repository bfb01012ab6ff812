// =============================================================================
// dmg_sequencer.sv : window schedule of row-block issues and exits
// =============================================================================

module dmg_sequencer
  import dmg_pkg::*;
#(
    parameter type cfg_t        = dmg_pkg::cfg_t,
    parameter type grid_t       = dmg_pkg::grid_t,
    parameter type slot_tag_t   = dmg_pkg::slot_tag_t,
    parameter type issue_req_t  = dmg_pkg::issue_req_t,
    parameter type settle_req_t = dmg_pkg::settle_req_t,
    parameter type exit_req_t   = dmg_pkg::exit_req_t,
    parameter type bank_hot_t   = dmg_pkg::bank_hot_t
) (
    input logic clk,
    input logic rst_n,

    // Shared structs carry fields that this unit does not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Slot grid, tags and idle state from the slotter
    input grid_t     grid,
    input slot_tag_t tag,
    input logic      idle,

    // Applied set and context iterations from the code table
    input cfg_t applied,

    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CONTEXTS-1:0][I_W-1:0] ctx_iter,

    // One clock ahead of the issue cycle
    output issue_req_t [R-1:0] issue_req,

    // Window index of the step formed in this clock, for early stopping
    output settle_req_t [R-1:0] settle_req,

    // At the capture cycle, with the bank decoded for the store read
    output exit_req_t exit_req,
    output bank_hot_t exit_hot
);

  localparam int unsigned HISTORY = W_MAX + 1;
  localparam int unsigned ISSUE_LEAD = 2;

  // The run starts at cycle 0, two clocks before the issue at cycle A, so the
  // tag arriving in that clock is bypassed into the window.
  if (ISSUE_A != ISSUE_LEAD) begin : g_lead_check
    $error("issue cycle A must equal the sequencer lead");
  end

  if ((ISSUE_A >= P_MIN) || (CAPTURE_X >= P_MIN)) begin : g_cycle_check
    $error("the first issue and the exit capture must fall inside the smallest slot");
  end

  if ((W_MAX & (W_MAX - 1)) != 0) begin : g_entry_check
    $error("message entries wrap by truncation, W_MAX must be a power of two");
  end

  // Every processor has a row block in the first step of the smallest window
  if (((R != 1) && (R != 2)) || (R > W_MIN)) begin : g_processor_check
    $error("the row processor count R must be 1 or 2, and at most W_MIN");
  end

  // The last write-back of a slot to its target, from index 3 in step 3 / R
  // of the last pass, is visible by cycle A + 3 / R - 1 of the next slot, and
  // the first write-back of that slot at cycle A + D. The capture must fall
  // between the two, and a commit must come before the first issue.
  if ((ISSUE_A + 3 / R - 1 > CAPTURE_X) || (CAPTURE_X >= ISSUE_A + D) ||
      (COMMIT_C - 1 >= ISSUE_A)) begin : g_capture_check
    $error("the exit capture or the commit is not between the write-backs around it");
  end

  // The window index of a processor is the step shifted left, with p below
  if ((R * ((W_MAX / R > D) ? W_MAX / R : D)) > (1 << W_W)) begin : g_index_check
    $error("window indices of the last step do not fit W_W bits");
  end

  // Iterations of context ctx. The select covers the contexts only, because
  // a tag index can reach past the last of R + 1 contexts.
  function automatic logic [I_W-1:0] iterations(input logic [CONTEXTS-1:0][I_W-1:0] iter,
                                                input ctx_id_t ctx);
    logic [I_W-1:0] result;

    result = '0;
    for (int x = 0; x < CONTEXTS; x++) begin
      if (ctx == ctx_id_t'(x)) begin
        result = iter[x];
      end
    end
    return result;
  endfunction

  // Offset of the row block position in every bank group, one-hot. The
  // offsets steer every edge lookup of an issue, so they are decoded here and
  // registered once for each group to keep the bank off the lookup path.
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // Group of the newest position, one-hot
  function automatic logic [GROUPS-1:0] newest_group(input logic [GROUP_W-1:0] bank);
    logic [GROUPS-1:0] result;

    for (int k = 0; k < GROUPS; k++) begin
      result[k] = (bank == GROUP_W'(k));
    end
    return result;
  endfunction

  // Group k holds offset j when the newest position sits in group j + k
  function automatic logic [GROUPS-1:0][DL-1:0] group_offsets(input logic [GROUPS-1:0] newest);
    logic [GROUPS-1:0][DL-1:0] result;

    for (int k = 0; k < GROUPS; k++) begin
      for (int j = 0; j < DL; j++) begin
        result[k][j] = newest[(j+k)%GROUPS];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag history
  // ---------------------------------------------------------------------------
  slot_tag_t history_q[HISTORY];

  // Tags older than the window of a smaller W stay behind after a frame, so
  // the history is cleared while idle to keep a larger new W from reading them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < HISTORY; d++) begin
        history_q[d] <= '0;
      end
    end else if (idle) begin
      for (int d = 0; d < HISTORY; d++) begin
        history_q[d].valid <= 1'b0;
      end
    end else if (tag.strobe) begin
      history_q[0] <= tag;
      for (int d = 1; d < HISTORY; d++) begin
        history_q[d] <= history_q[d-1];
      end
    end
  end

  // Groups are decoded ahead of the window select, which is the later input
  logic [GROUPS-1:0] tag_group;
  logic [GROUPS-1:0] history_group[W_MAX];

  always_comb begin
    tag_group = newest_group(tag.bank[GROUP_W-1:0]);
    for (int d = 0; d < W_MAX; d++) begin
      history_group[d] = newest_group(history_q[d].bank[GROUP_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Window size
  // ---------------------------------------------------------------------------
  // W and what follows from it are copied a clock after the applied set, to
  // keep the set off the issue path. W changes only at a start of frame that
  // finds the decoder idle, and in the clock after it the window is empty and
  // the index is too small to wrap, so the old copy decides nothing.
  logic [W_W-1:0] window_w_q;
  logic [W_W-1:0] newest_index_q;
  logic [W_W-1:0] last_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_w_q     <= CFG_RESET.w;
      newest_index_q <= CFG_RESET.w - W_W'(1);
      last_index_q   <= spacing(CFG_RESET.w) - W_W'(1);
    end else begin
      window_w_q     <= applied.w;
      newest_index_q <= applied.w - W_W'(1);
      last_index_q   <= spacing(applied.w) - W_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Pass and index counters
  // ---------------------------------------------------------------------------
  logic [    I_W-1:0] pass_q;
  logic [    W_W-1:0] index_q;
  logic [ENTRY_W-1:0] slot_q;
  logic [    I_W-1:0] pass_now;
  logic [    W_W-1:0] index_now;
  logic [ENTRY_W-1:0] slot_now;

  always_comb begin
    pass_now  = grid.first ? '0 : pass_q;
    index_now = grid.first ? '0 : index_q;
    slot_now  = grid.first ? slot_q + ENTRY_W'(1) : slot_q;
  end

  // The pass count saturates at I_MAX, where every index is a bubble
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q  <= '0;
      index_q <= '0;
      slot_q  <= '0;
    end else begin
      slot_q <= slot_now;
      if (index_now >= last_index_q) begin
        index_q <= '0;
        pass_q  <= (pass_now == I_W'(I_MAX)) ? pass_now : pass_now + I_W'(1);
      end else begin
        index_q <= index_now + W_W'(1);
        pass_q  <= pass_now;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue request
  // ---------------------------------------------------------------------------
  // Both outcomes of the slot strobe are formed from registers and the strobe
  // selects between them last, to keep its fan-out off the window select.
  // Step m issues window index R m + p on processor p.
  issue_req_t [R-1:0] issue_sel;

  for (genvar p = 0; p < R; p++) begin : g_issue
    logic [W_W-1:0] window_index;

    assign window_index = (index_q << $clog2(R)) | W_W'(p);

    // Row block of a continuing slot
    /* verilator lint_off UNUSEDSIGNAL */
    slot_tag_t               hold_block;
    slot_tag_t               start_block;
    /* verilator lint_on UNUSEDSIGNAL */
    issue_req_t              hold_req;
    issue_req_t              start_req;
    logic       [GROUPS-1:0] hold_group;
    logic       [GROUPS-1:0] start_group;

    always_comb begin
      hold_block = history_q[0];
      hold_group = history_group[0];
      for (int d = 1; d < W_MAX; d++) begin
        if (W_W'(d) == newest_index_q - window_index) begin
          hold_block = history_q[d];
          hold_group = history_group[d];
        end
      end

      hold_req = '0;
      hold_req.valid = (window_index <= newest_index_q) && hold_block.valid &&
          (pass_q < iterations(ctx_iter, hold_block.ctx));
      hold_req.first = (pass_q == '0) && (window_index == newest_index_q);
      hold_req.ctx = hold_block.ctx;
      hold_req.pos = hold_block.pos;
      hold_req.phase = hold_block.phase;
      hold_req.bank = hold_block.bank;
      hold_req.offset_hot = group_offsets(hold_group);
      hold_req.entry = slot_q - ENTRY_W'(window_w_q) + ENTRY_W'(window_index);
    end

    // Row block at the start of a slot, pass 0 and window index p
    always_comb begin
      start_block = tag;
      start_group = tag_group;
      for (int d = 1; d < W_MAX; d++) begin
        if (W_W'(d + p) == newest_index_q) begin
          start_block = history_q[d-1];
          start_group = history_group[d-1];
        end
      end

      start_req = '0;
      start_req.valid = start_block.valid && (iterations(ctx_iter, start_block.ctx) != '0);
      start_req.first = (newest_index_q == W_W'(p));
      start_req.ctx = start_block.ctx;
      start_req.pos = start_block.pos;
      start_req.phase = start_block.phase;
      start_req.bank = start_block.bank;
      start_req.offset_hot = group_offsets(start_group);
      start_req.entry = slot_q + ENTRY_W'(1) - ENTRY_W'(window_w_q) + ENTRY_W'(p);
    end

    // Late select. The group offsets repeat the four decodes of the bank, and
    // the copies must stay apart.
    (* keep *)
    issue_req_t issue_q;

    assign issue_sel[p] = tag.strobe ? start_req : hold_req;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_q <= '0;
      end else if (issue_sel[p].valid) begin
        issue_q <= issue_sel[p];
      end else begin
        issue_q.valid <= 1'b0;
      end
    end

    assign issue_req[p] = issue_q;
  end

  // ---------------------------------------------------------------------------
  // Early stopping
  // ---------------------------------------------------------------------------
  // Formed from the counters alone, ahead of the late select, so the skip of
  // the settle unit is a flop when the code table loads the issue.
  always_comb begin
    for (int p = 0; p < R; p++) begin
      settle_req[p].index = (index_now << $clog2(R)) | W_W'(p);
      settle_req[p].valid = settle_req[p].index <= newest_index_q;
      settle_req[p].first = (pass_now == '0) && (settle_req[p].index == newest_index_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Exit request
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  slot_tag_t target;
  /* verilator lint_on UNUSEDSIGNAL */
  exit_req_t exit_q;

  // The target g - W is W slots behind the newest tag
  always_comb begin
    target = history_q[0];
    for (int d = 1; d < HISTORY; d++) begin
      if (W_W'(d) == window_w_q) begin
        target = history_q[d];
      end
    end
  end

  // Each lane run of the store reads its own copy of the bank
  (* keep *)
  bank_hot_t exit_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_hot_q <= bank_hot('0);
    end else if (grid.cycle == CYCLE_W'(CAPTURE_X - 1)) begin
      exit_hot_q <= bank_hot(target.bank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_q <= '0;
    end else if (grid.cycle == CYCLE_W'(CAPTURE_X - 1)) begin
      exit_q.valid   <= target.valid;
      exit_q.ctx     <= target.ctx;
      exit_q.pos     <= target.pos;
      exit_q.phase   <= target.phase;
      exit_q.first   <= target.first;
      exit_q.last    <= target.last;
      exit_q.tail    <= target.tail;
      exit_q.quarter <= target.quarter;
      exit_q.sent    <= target.sent;
      exit_q.cadence <= target.cadence;
      exit_q.bank    <= target.bank;
    end else begin
      exit_q.valid <= 1'b0;
    end
  end

  assign exit_req = exit_q;
  assign exit_hot = exit_hot_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  localparam int unsigned COUNT_MAX = W_MAX * I_MAX;

  logic [I_W-1:0] issue_pass_q;
  logic [W_W-1:0] issue_index_q;
  logic [ENTRY_W-1:0] issue_slot_q;
  logic [31:0]    run_q;
  logic [31:0]    issue_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pass_q  <= '0;
      issue_index_q <= '0;
      issue_slot_q  <= '0;
      run_q         <= '0;
      issue_run_q   <= '0;
    end else begin
      issue_pass_q  <= pass_now;
      issue_index_q <= index_now;
      issue_slot_q  <= slot_now;
      issue_run_q   <= grid.first ? run_q + 1 : run_q;
      if (grid.first) begin
        run_q <= run_q + 1;
      end
    end
  end

  // Issues of this clock by message entry, at most one each
  logic [W_MAX-1:0]          entry_hit;
  logic [W_MAX-1:0]          entry_first;
  logic [W_MAX-1:0][I_W-1:0] entry_iter;

  always_comb begin
    entry_hit   = '0;
    entry_first = '0;
    entry_iter  = '0;
    for (int p = 0; p < R; p++) begin
      if (issue_req[p].valid) begin
        entry_hit[issue_req[p].entry]   = 1'b1;
        entry_first[issue_req[p].entry] = issue_req[p].first;
        entry_iter[issue_req[p].entry]  = ctx_iter[issue_req[p].ctx];
      end
    end
  end

  // Per message entry: spacing, pass order and issue count of its row block
  logic [W_MAX-1:0][2:0] since_q;
  logic [W_MAX-1:0][I_W-1:0] last_pass_q;
  logic [W_MAX-1:0][31:0] last_run_q;
  logic [W_MAX-1:0][7:0] count_q;
  logic [W_MAX-1:0][7:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q     <= '1;
      last_pass_q <= '0;
      last_run_q  <= '0;
      count_q     <= '0;
      expect_q    <= '0;
    end else begin
      for (int e = 0; e < W_MAX; e++) begin
        if (entry_hit[e]) begin
          since_q[e]     <= 3'd1;
          last_pass_q[e] <= issue_pass_q;
          last_run_q[e]  <= issue_run_q;
          if (entry_first[e]) begin
            count_q[e]  <= 8'd1;
            expect_q[e] <= 8'(applied.w * entry_iter[e]);
          end else begin
            count_q[e] <= count_q[e] + 8'd1;
          end
        end else if (since_q[e] != 3'd7) begin
          since_q[e] <= since_q[e] + 3'd1;
        end
      end
    end
  end

  // Newest slot first, including the tag of this clock
  slot_tag_t window[HISTORY];

  always_comb begin
    for (int d = 0; d < HISTORY; d++) begin
      if (!tag.strobe) begin
        window[d] = history_q[d];
      end else if (d == 0) begin
        window[d] = tag;
      end else begin
        window[d] = history_q[d-1];
      end
    end
  end

  a_strobe_first :
  assert property (@(posedge clk) disable iff (!rst_n) tag.strobe == grid.first)
  else $error("tag strobe and grid cycle 0 disagree");

  for (genvar p = 0; p < R; p++) begin : g_check_issue
    // Window index of processor p in the step of this clock and of the issue
    logic [W_W-1:0] index_ref;
    logic [W_W-1:0] issue_index;

    assign index_ref   = W_W'(R * int'(index_now) + p);
    assign issue_index = W_W'(R * int'(issue_index_q) + p);

    // Issue formed in one step from the strobe, against the late select
    /* verilator lint_off UNUSEDSIGNAL */
    slot_tag_t  block;
    /* verilator lint_on UNUSEDSIGNAL */
    logic       issuing_ref;
    issue_req_t issue_ref;

    always_comb begin
      block = window[0];
      for (int d = 1; d < W_MAX; d++) begin
        if (W_W'(d) == newest_index_q - index_ref) begin
          block = window[d];
        end
      end

      issuing_ref     = (index_ref <= newest_index_q) && block.valid &&
                        (pass_now < ctx_iter[block.ctx]);

      issue_ref = '0;
      issue_ref.valid = issuing_ref;
      issue_ref.first = (pass_now == '0) && (index_ref == newest_index_q);
      issue_ref.ctx = block.ctx;
      issue_ref.pos = block.pos;
      issue_ref.phase = block.phase;
      issue_ref.bank = block.bank;
      issue_ref.entry = slot_now - ENTRY_W'(window_w_q) + ENTRY_W'(index_ref);
      for (int k = 0; k < GROUPS; k++) begin
        for (int j = 0; j < DL; j++) begin
          issue_ref.offset_hot[k][j] = (block.bank[GROUP_W-1:0] - GROUP_W'(k) == GROUP_W'(j));
        end
      end
    end

    a_issue_late_select :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_sel[p].valid == issuing_ref) && (!issuing_ref || (issue_sel[p] == issue_ref)))
    else $error("late-selected issue of processor %0d unlike index %0d", p, index_ref);

    a_settle_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      (settle_req[p].index == index_ref) &&
        (!issue_sel[p].valid || (settle_req[p].valid && (settle_req[p].first == issue_sel[p].first))))
    else $error("early-stopping step of processor %0d unlike its issue", p);

    a_issue_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |-> (issue_index < applied.w) && (issue_pass_q < I_W'(I_MAX)))
    else $error("issue outside the window, index %0d pass %0d", issue_index, issue_pass_q);

    a_issue_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_req[p].valid |->
        (issue_req[p].entry == issue_slot_q - ENTRY_W'(applied.w) + ENTRY_W'(issue_index)))
    else $error("entry %0d unlike window index %0d", issue_req[p].entry, issue_index);

    a_issue_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_req[p].valid && !issue_req[p].first) |-> (since_q[issue_req[p].entry] >= 3'(D)))
    else
      $error(
          "row block of entry %0d issued %0d cycles after its previous issue",
          issue_req[p].entry,
          since_q[issue_req[p].entry]
      );

    a_issue_pass_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_req[p].valid && !issue_req[p].first) |->
        ((issue_run_q == last_run_q[issue_req[p].entry]) &&
         (issue_pass_q == last_pass_q[issue_req[p].entry] + I_W'(1))) ||
        ((issue_run_q == last_run_q[issue_req[p].entry] + 1) && (issue_pass_q == '0) &&
         (last_pass_q[issue_req[p].entry] == ctx_iter[issue_req[p].ctx] - I_W'(1))))
    else $error("row block of entry %0d issued out of pass order", issue_req[p].entry);

    a_issue_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_req[p].valid && issue_req[p].first) |->
        (issue_pass_q == '0) && (issue_index == applied.w - W_W'(1)))
    else $error("first visit not at pass 0 of the newest index");

    a_issue_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_req[p].valid && issue_req[p].first) |->
        (count_q[issue_req[p].entry] == expect_q[issue_req[p].entry]))
    else
      $error(
          "row block of entry %0d left after %0d of %0d issues",
          issue_req[p].entry,
          count_q[issue_req[p].entry],
          expect_q[issue_req[p].entry]
      );

    a_issue_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      (issue_req[p].valid && !issue_req[p].first) |->
        (count_q[issue_req[p].entry] < 8'(COUNT_MAX)))
    else $error("row block of entry %0d issued too often", issue_req[p].entry);

    // Processors of one step hold consecutive window indices, so their
    // entries differ and follow the entry of processor 0
    if (p > 0) begin : g_check_pair
      a_issue_step_entries :
      assert property (@(posedge clk) disable iff (!rst_n)
        (issue_req[0].valid && issue_req[p].valid) |->
          (issue_req[p].entry != issue_req[0].entry) &&
          (issue_req[p].entry == issue_req[0].entry + ENTRY_W'(p)))
      else
        $error(
            "entries %0d and %0d of one step not at consecutive window indices",
            issue_req[0].entry,
            issue_req[p].entry
        );
    end
  end

  // The copy of W lags the applied set only where no decision reads it
  logic window_empty;

  always_comb begin
    window_empty = 1'b1;
    for (int d = 0; d < W_MAX; d++) begin
      if (window[d].valid) begin
        window_empty = 1'b0;
      end
    end
  end

  a_window_copy_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    (window_w_q != applied.w) |->
      window_empty && (index_now < W_W'(D - 1)) && (grid.cycle != CYCLE_W'(CAPTURE_X - 1)))
  else $error("copy of W %0d used while the applied W is %0d", window_w_q, applied.w);

  a_window_copy_derived :
  assert property (@(posedge clk) disable iff (!rst_n)
    (newest_index_q == window_w_q - W_W'(1)) &&
    (last_index_q == spacing(
      window_w_q
  ) - W_W'(1)))
  else $error("derived copies of W disagree with W %0d", window_w_q);

  // Exits leave in position order, one per slot within a frame
  logic             exit_seen_q;
  /* verilator lint_off UNUSEDSIGNAL */
  exit_req_t        exit_prev_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [31:0] exit_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_seen_q <= 1'b0;
      exit_prev_q <= '0;
      exit_run_q  <= '0;
    end else if (exit_req.valid) begin
      exit_seen_q <= 1'b1;
      exit_prev_q <= exit_req;
      exit_run_q  <= run_q;
    end
  end

  a_exit_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    exit_req.valid |-> (grid.cycle == CYCLE_W'(CAPTURE_X)))
  else $error("exit request at cycle %0d", grid.cycle);

  a_exit_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    (exit_req.valid && !exit_req.first && exit_seen_q) |->
      (exit_req.ctx == exit_prev_q.ctx) && !exit_prev_q.last &&
      (exit_req.pos == exit_prev_q.pos + POS_W'(1)) && (run_q == exit_run_q + 1))
  else $error("exit of position %0d does not follow position %0d", exit_req.pos, exit_prev_q.pos);

  a_exit_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    (exit_req.valid && exit_req.first) |->
      (exit_req.pos == '0) && (!exit_seen_q || exit_prev_q.last))
  else $error("frame exit starts before the previous frame has left");

  a_exit_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    (exit_seen_q && !exit_prev_q.last && (grid.cycle == CYCLE_W'(CAPTURE_X)) &&
     (run_q == exit_run_q + 1)) |-> exit_req.valid)
  else $error("frame stopped exiting after position %0d", exit_prev_q.pos);

  // Parity beats a position of the exit's Z has
  punct_t exit_parity;

  assign exit_parity = sent_parity('0, exit_req.quarter);

  a_exit_sent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    exit_req.valid |-> ((exit_req.sent & ~exit_parity) == '0))
  else $error("sent parity beats %0h of position %0d beyond 2Q", exit_req.sent, exit_req.pos);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
