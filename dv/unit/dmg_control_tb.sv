// =============================================================================
// dmg_control_tb.sv : slotter, sequencer, settle unit and code table test
// =============================================================================

module dmg_control_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int REPORT_MAX = 30;
  localparam int FRAMES = 17;
  localparam int GRIDS = 11;
  localparam int SLOT_SPAN = 1000;  // slot key = grid * SLOT_SPAN + slot
  localparam int CHECK_END = 100000;

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  logic                                    clk;
  logic                                    rst_n;
  logic                                    line_valid;
  logic         [     LINE_W-1:0]          line_data;
  logic         [LINE_USER_W-1:0]          line_user;
  logic                                    line_last;
  dec_ctrl_t                               ctrl;
  dec_status_t                             status;
  frame_start_t                            frame_start;
  grid_t                                   grid;
  slot_tag_t                               tag;
  commit_t                                 commit;
  cfg_t                                    applied;
  logic         [   CONTEXTS-1:0][I_W-1:0] ctx_iter;
  issue_req_t   [          R-1:0]          issue_req;
  issue_t       [          R-1:0]          issue;
  group_hot_t   [          R-1:0]          issue_hot;
  exit_req_t                               exit_req;
  bank_hot_t                               exit_hot;
  query_edges_t                            query_edges;
  settle_req_t  [          R-1:0]          settle_req;
  visit_flags_t [          R-1:0]          flags;
  logic         [          R-1:0]          visit;
  logic         [          R-1:0]          skip;
  logic         [          R-1:0]          skipped;

  dmg_slotter u_slotter (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_valid (line_valid),
      .line_data  (line_data),
      .line_user  (line_user),
      .line_last  (line_last),
      .ctrl       (ctrl),
      .applied    (applied),
      .status     (status),
      .frame_start(frame_start),
      .grid       (grid),
      .tag        (tag),
      .commit     (commit)
  );

  dmg_code_table u_code_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .pending    (ctrl.pending),
      .applied    (applied),
      .ctx_iter   (ctx_iter),
      .issue_req  (issue_req),
      .skip       (skip),
      .issue      (issue),
      .issue_hot  (issue_hot),
      .skipped    (skipped),
      .query_req  (exit_req),
      .query_edges(query_edges)
  );

  dmg_sequencer u_sequencer (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .tag       (tag),
      .idle      (status.idle),
      .applied   (applied),
      .ctx_iter  (ctx_iter),
      .issue_req (issue_req),
      .settle_req(settle_req),
      .exit_req  (exit_req),
      .exit_hot  (exit_hot)
  );

  always_comb begin
    for (int p = 0; p < R; p++) begin
      visit[p] = issue[p].valid;
    end
  end

  dmg_settle u_settle (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .window_w  (applied.w),
      .recon_drop(status.recon_drop),
      .req       (settle_req),
      .visit     (visit),
      .skipped   (skipped),
      .flags     (flags),
      .skip      (skip)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Times are clock numbers. A beat driven in port clock n is in the input
  // register, and its events are expected, in clock n + 1.
  typedef struct {
    int     grid_id;
    int     origin;   // port clock of cycle 0 of grid slot 0
    int     p;
    int     w;
    int     i;
    int     l;
    int     t;
    int     j;
    int     q;        // quarters of M in Z
    int     sf;       // grid slot of position 0
    int     ctx;
    int     es;       // early stopping
    int     noise;    // percent of visits that disturb
    int     stop;     // no event expected from this clock on
    table_t shifts;
    punct_set_t pm;   // puncturing masks, by position mod 4
  } frame_m_t;

  frame_m_t               frames        [FRAMES];

  // Line schedule by port clock
  bit                     beat_valid    [int];
  logic      [LINE_W-1:0] beat_data     [int];
  logic      [       1:0] beat_user     [int];
  bit                     beat_last     [int];

  // Expected events by clock, issues by R clock + processor
  commit_t                exp_commit    [int];
  issue_t                 exp_issue     [int];
  int                     exp_block     [int];
  int                     exp_grid      [int];
  exit_req_t              exp_exit      [int];
  slot_tag_t              exp_tag       [int];
  bit                     exp_err       [int];
  bit                     exp_start     [int];
  bit                     exp_take      [int];
  int                     exp_ctx       [int];
  bit                     exp_recon     [int];

  // Early stopping, by issue key: frame, pass, slot cycle of the issue and
  // P, I and ES of its frame
  int                     exp_frame     [int];
  int                     exp_pass      [int];
  int                     exp_cycle     [int];
  int                     exp_p         [int];
  int                     exp_iter      [int];
  bit                     exp_es        [int];

  // Grid spans [first, end) of clocks with a known slot cycle
  int                     span_first    [ GRIDS];
  int                     span_end      [ GRIDS];
  int                     span_origin   [ GRIDS];
  int                     span_p        [ GRIDS];

  // Busy and wait intervals [first, end)
  int                     busy_first    [     $];
  int                     busy_end      [     $];
  int                     wait_first    [     $];
  int                     wait_end      [     $];

  // Control schedule
  int                     apply_clock   [     $];
  cfg_t                   apply_set     [     $];
  bit                     apply_sync    [     $];
  int                     reset_clock;
  int                     release_clock;
  int                     disable_clock;
  int                     enable_clock;
  int                     end_clock;

  int                     entry_offset  [ GRIDS];
  bit                     entry_known   [ GRIDS];

  int                     now;
  int                     passed;
  int                     failed;
  int                     starts;

  function automatic void score(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_MAX) begin
        $error("clock %0d: %s", now, what);
      end
    end
  endfunction

  function automatic int wrap(int value, int modulus);
    return ((value % modulus) + modulus) % modulus;
  endfunction

  function automatic table_t random_table(int q);
    table_t result;

    for (int e = 0; e < T_MAX; e++) begin
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          result[e][j][c] = shift_t'($urandom_range(q * QUARTER - 1));
        end
      end
    end
    return result;
  endfunction

  // Issue steps of a pass, ceil(W / R), and the pass spacing
  function automatic int steps_of(int w);
    return (w + R - 1) / R;
  endfunction

  function automatic int spacing_of(int w);
    return (steps_of(w) > D) ? steps_of(w) : D;
  endfunction

  // Context of the next accepted start of frame, in turn from 0 after reset
  function automatic int next_ctx();
    int ctx;

    ctx    = starts % CONTEXTS;
    starts = starts + 1;
    return ctx;
  endfunction

  // Largest I up to i_max that fits W and P
  function automatic int fit_i(int w, int p, int i_max);
    int spacing_m;

    spacing_m = spacing_of(w);
    for (int i = i_max; i > 1; i--) begin
      if (((i - 1) * spacing_m + steps_of(w) <= p) && ((i - 1) * spacing_m + D <= p - 1)) begin
        return i;
      end
    end
    return 1;
  endfunction

  function automatic cfg_t make_set(int w, int i, int p, int l, int t, int j, int q);
    cfg_t set;

    set.z      = Z_W'(q * QUARTER);
    set.j      = J_W'(j);
    set.w      = W_W'(w);
    set.i      = I_W'(i);
    set.p      = P_W'(p);
    set.l      = L_W'(l);
    set.t      = T_W'(t);
    set.shifts = random_table(q);
    set.es     = 1'b0;
    set.pm     = '0;
    return set;
  endfunction

  function automatic frame_m_t make_frame(int grid_id, int origin, cfg_t set, int sf, int ctx);
    frame_m_t frame;

    frame.grid_id = grid_id;
    frame.origin  = origin;
    frame.p       = int'(set.p);
    frame.w       = int'(set.w);
    frame.i       = int'(set.i);
    frame.l       = int'(set.l);
    frame.t       = int'(set.t);
    frame.j       = int'(set.j);
    frame.q       = int'(set.z) / QUARTER;
    frame.sf      = sf;
    frame.ctx     = ctx;
    frame.es      = int'(set.es);
    frame.noise   = 0;
    frame.stop    = CHECK_END;
    frame.shifts  = set.shifts;
    frame.pm      = set.pm;
    return frame;
  endfunction

  function automatic int slot_clock(frame_m_t frame, int slot);
    return frame.origin + slot * frame.p;
  endfunction

  function automatic post_t committed(logic [LLR_W-1:0] llr);
    if (llr == 6'b100000) begin
      return post_t'(-LLR_MAX);
    end
    return post_t'(llr_t'(llr));
  endfunction

  function automatic bit tail_position(frame_m_t frame, int pos);
    return pos >= frame.l - frame.j + 1;
  endfunction

  // One edge of row block pos, for position pos - j and column c
  function automatic edge_t model_edge(frame_m_t frame, int pos, int j, int c);
    edge_t result;
    int    q;

    q              = pos - j;
    result.present = (q >= 0) && (j < frame.j);
    result.pinned  = (c == 0) && result.present && tail_position(frame, q);
    result.shift   = result.present ? frame.shifts[q%frame.t][j][c] : '0;
    return result;
  endfunction

  function automatic issue_t model_issue(frame_m_t frame, int pos, bit first);
    issue_t result;
    int     bank;

    result       = '0;
    result.valid = 1'b1;
    result.first = first;
    bank         = wrap(frame.sf + pos, NB);
    for (int k = 0; k < GROUPS; k++) begin
      int j;

      j = 0;
      for (int n = 0; n < DL; n++) begin
        if (wrap(frame.sf + pos - n, GROUPS) == k) begin
          j = n;
        end
      end
      result.sel[k] = GSEL_W'(wrap(bank - j, NB) / GROUPS);
      for (int c = 0; c < COLS; c++) begin
        result.edges[k][c] = model_edge(frame, pos, j, c);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario builders
  // ---------------------------------------------------------------------------
  function automatic void put_beat(int clock, logic [1:0] user, bit last);
    logic [LINE_W-1:0] data;

    for (int lane = 0; lane < LANES; lane++) begin
      data[lane*LLR_W+:LLR_W] = ($urandom_range(7) == 0) ? 6'b100000 : LLR_W'($urandom);
    end
    beat_valid[clock] = 1'b1;
    beat_data[clock]  = data;
    beat_user[clock]  = user;
    beat_last[clock]  = last;
  endfunction

  function automatic void expect_error(int port_clock, int stop);
    if (port_clock + 1 < stop) begin
      exp_err[port_clock+1] = 1'b1;
    end
  endfunction

  // Sends position pos of frame f with at most one fault of each kind
  function automatic void send_position(int f, int pos, int missing, int bad_sof, int last_flip,
                                        int stray);
    frame_m_t  frame;
    int        slot;
    int        base;
    bit        tail;
    bit        last_pos;
    bit        flagged;
    position_t post;
    slot_tag_t tag_m;

    frame    = frames[f];
    slot     = frame.sf + pos;
    base     = slot_clock(frame, slot);
    tail     = tail_position(frame, pos);
    last_pos = (pos == frame.l - 1);
    flagged  = 1'b0;
    post     = '0;

    for (int k = 0; k < 4 * frame.q; k++) begin
      int         clock;
      logic [1:0] user;
      bit         last;
      int         column;

      clock  = base + k;
      column = (k >= 2 * frame.q);
      if ((tail && !column) || (clock >= frame.stop)) begin
        continue;
      end
      if (k == missing) begin
        expect_error(clock, frame.stop);
        flagged = 1'b1;
        continue;
      end

      user = '0;
      user[USER_SOF] = ((pos == 0) && (k == 0)) || (k == bad_sof);
      last = (last_pos && (k == 4 * frame.q - 1)) ^ (k == last_flip);
      put_beat(clock, user, last);

      if (k == bad_sof) begin
        expect_error(clock, frame.stop);
        flagged = 1'b1;
        continue;
      end
      if (k == last_flip) begin
        expect_error(clock, frame.stop);
        flagged = 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int b;

        b = (k - column * 2 * frame.q) * LANES + lane;
        post[column][b] = committed(beat_data[clock][lane*LLR_W+:LLR_W]);
      end
    end

    if (stray >= 0) begin
      put_beat(base + stray, 2'b00, 1'b0);
      expect_error(base + stray, frame.stop);
      flagged = 1'b1;
    end

    // Lanes Z and above stay 0
    if (tail) begin
      for (int n = 0; n < frame.q * QUARTER; n++) begin
        post[0][n] = post_t'(POST_MAX);
      end
    end

    // Commit at cycle C - 1 of the next slot
    if (slot_clock(frame, slot + 1) + COMMIT_C < frame.stop) begin
      exp_commit[slot_clock(frame, slot+1)+COMMIT_C] = '{
          valid: 1'b1, bank: BANK_W'(slot % NB), hot: bank_hot(BANK_W'(slot % NB)), post: post};
    end

    tag_m.strobe  = 1'b1;
    tag_m.valid   = 1'b1;
    tag_m.ctx     = ctx_id_t'(frame.ctx);
    tag_m.pos     = POS_W'(pos);
    tag_m.phase   = PHASE_W'(pos % frame.t);
    tag_m.first   = (pos == 0);
    tag_m.last    = last_pos;
    tag_m.tail    = tail;
    tag_m.quarter = quarter_t'(frame.q - 1);
    tag_m.sent    = '0;
    for (int n = 0; n < 2 * frame.q; n++) tag_m.sent[n] = !frame.pm[pos%4][n];
    tag_m.cadence = flagged;
    tag_m.bank    = BANK_W'(slot % NB);
    if (slot_clock(frame, slot + 1) + 1 < frame.stop) begin
      exp_tag[slot_clock(frame, slot+1)+1] = tag_m;
    end

    // Exit at cycle X of slot pos + W + 1
    if (slot_clock(frame, slot + frame.w + 1) + CAPTURE_X + 1 < frame.stop) begin
      exp_exit[slot_clock(
          frame, slot+frame.w+1
      )+CAPTURE_X+1] =
      '{
          valid  : 1'b1,
          ctx    : tag_m.ctx,
          pos    : tag_m.pos,
          phase  : tag_m.phase,
          first  : tag_m.first,
          last   : tag_m.last,
          tail   : tag_m.tail,
          quarter: tag_m.quarter,
          sent   : tag_m.sent,
          cadence: tag_m.cadence,
          bank   : tag_m.bank
      };
    end
  endfunction

  // Issues of every row block of frame f. Window index k is issued in step
  // k / R of every pass, on processor k mod R.
  function automatic void expect_issues(int f);
    frame_m_t frame;
    int       spacing_m;

    frame     = frames[f];
    spacing_m = spacing_of(frame.w);
    for (int pos = 0; pos < frame.l; pos++) begin
      int block;

      block = frame.sf + pos;
      for (int s = block + 1; s <= block + frame.w; s++) begin
        int k;

        k = block - s + frame.w;
        for (int i = 0; i < frame.i; i++) begin
          int clock;
          int key;

          clock = slot_clock(frame, s) + ISSUE_A + i * spacing_m + k / R + 1;
          key   = clock * R + k % R;
          if (clock < frame.stop) begin
            if (exp_issue.exists(key)) begin
              $error("model: two issues expected at clock %0d on processor %0d", clock, k % R);
            end
            exp_issue[key] = model_issue(frame, pos, (s == block + 1) && (i == 0));
            exp_block[key] = block;
            exp_grid[key]  = frame.grid_id;
            exp_frame[key] = f;
            exp_pass[key]  = i;
            exp_cycle[key] = ISSUE_A + i * spacing_m + k / R;
            exp_p[key]     = frame.p;
            exp_iter[key]  = frame.i;
            exp_es[key]    = (frame.es != 0);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Early stopping reference
  // ---------------------------------------------------------------------------
  // Section 12 of the specification in clock numbers. Row blocks are keyed by
  // grid and grid row-block number, not by window index, and the flags of
  // every visit are drawn here at the noise of its frame.
  localparam int REACH = 3;  // neighbours b - 3 to b + 3
  localparam int F = 6;  // issue of a visit to its flags known

  typedef struct {
    int clock;
    int grid_id;
    int block;
    bit disturb;
  } visit_m_t;

  typedef struct {
    int known;
    int grid_id;
    int block;
  } disturb_m_t;

  bit           ref_settled  [int];  // by grid * SLOT_SPAN + row block
  visit_m_t     ref_visits   [$];
  disturb_m_t   ref_disturbs [$];
  bit           drop_cleared [int];  // bits cleared by the last drop
  int           drop_clock;
  bit           drop_last;  // a drop in the previous clock, whose clear is due
  visit_flags_t flags_at     [int];  // by clock * R + processor
  int           block_issues [int];
  int           block_skips  [int];

  int cover_skips;      // skipped issues
  int cover_boundary;   // skipped in cycles 0 to A - 1 of the next slot
  int cover_pending;    // settled with ES = 1, run for a neighbour's pending visit
  int cover_blocked;    // clean flags kept from a gain by an earlier disturb
  int cover_left;       // flags dropped because their row block had left
  int cover_mixed;      // one processor skips while another issues
  int cover_single;     // skips of frames with I = 1
  int cover_drop;       // set bits cleared by a reconfiguration drop
  int cover_drop_next;  // issue in the clock after a drop that cleared its bit
  int cover_reset;      // set bits cleared by the reset
  int cover_first;      // first visits of frames with ES = 1
  int settle_checks;    // clocks with the settled bits compared

  function automatic int block_key(int grid_id, int block);
    return grid_id * SLOT_SPAN + block;
  endfunction

  // W of grid s, taken from a frame that runs on it
  function automatic int grid_w(int s);
    for (int f = 0; f < FRAMES; f++) begin
      if ((frames[f].p != 0) && (frames[f].grid_id == s)) begin
        return frames[f].w;
      end
    end
    return int'(CFG_RESET.w);
  endfunction

  // Row block b of grid s is in the window from cycle 0 of slot b + 1 up to
  // cycle 0 of slot b + W + 1
  function automatic bit in_window(int s, int block, int clock);
    int enter;
    int leave;

    if ((span_p[s] == 0) || (clock < span_first[s]) || (clock >= span_end[s])) begin
      return 1'b0;
    end
    enter = span_origin[s] + (block + 1) * span_p[s] + 1;
    leave = span_origin[s] + (block + grid_w(s) + 1) * span_p[s] + 1;
    return (clock >= enter) && (clock < leave);
  endfunction

  function automatic bit settled_of(int s, int block, int clock);
    int key;

    key = block_key(s, block);
    return in_window(s, block, clock) && ref_settled.exists(key) && ref_settled[key];
  endfunction

  function automatic bit near(int a, int b);
    return (a - b >= -REACH) && (a - b <= REACH);
  endfunction

  // A neighbour's visit whose write-back the issue at clock sees while its
  // flags are not known, in or out of the window
  function automatic bit pending_of(int s, int block, int clock);
    foreach (ref_visits[n]) begin
      if ((ref_visits[n].grid_id == s) && (ref_visits[n].block != block) &&
          near(ref_visits[n].block, block) && (ref_visits[n].clock >= clock - F) &&
          (ref_visits[n].clock <= clock - D)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Flags known at clock act: rule 1 for every disturb, rule 2 for every
  // clean visit without an earlier disturb around it in flight, rule 1 last
  function automatic void settle_update(int clock);
    int clears[$];
    int gains [$];

    foreach (ref_visits[n]) begin
      if ((ref_visits[n].clock == clock - F) && ref_visits[n].disturb &&
          in_window(ref_visits[n].grid_id, ref_visits[n].block, clock)) begin
        ref_disturbs.push_back('{clock, ref_visits[n].grid_id, ref_visits[n].block});
        for (int d = -REACH; d <= REACH; d++) begin
          clears.push_back(block_key(ref_visits[n].grid_id, ref_visits[n].block + d));
        end
      end
    end

    foreach (ref_visits[n]) begin
      bit blocked;
      bit earlier;

      if (ref_visits[n].clock != clock - F) begin
        continue;
      end
      if (!in_window(ref_visits[n].grid_id, ref_visits[n].block, clock)) begin
        cover_left++;
        continue;
      end
      if (ref_visits[n].disturb) begin
        continue;
      end
      blocked = 1'b0;
      earlier = 1'b0;
      foreach (ref_disturbs[m]) begin
        if ((ref_disturbs[m].grid_id == ref_visits[n].grid_id) &&
            near(ref_disturbs[m].block, ref_visits[n].block) &&
            (ref_disturbs[m].known > ref_visits[n].clock) && (ref_disturbs[m].known <= clock)) begin
          blocked = 1'b1;
          earlier = earlier || (ref_disturbs[m].known < clock);
        end
      end
      if (earlier) begin
        cover_blocked++;
      end
      if (!blocked) begin
        gains.push_back(block_key(ref_visits[n].grid_id, ref_visits[n].block));
      end
    end

    foreach (gains[n]) begin
      ref_settled[gains[n]] = 1'b1;
    end
    foreach (clears[n]) begin
      ref_settled[clears[n]] = 1'b0;
    end

    // Keep what a visit issued F clocks ago can still need
    while ((ref_visits.size() != 0) && (ref_visits[0].clock < clock - F - 1)) begin
      void'(ref_visits.pop_front());
    end
    while ((ref_disturbs.size() != 0) && (ref_disturbs[0].known < clock - F - 1)) begin
      void'(ref_disturbs.pop_front());
    end
  endfunction

  // Set bits of row blocks in the window, cleared by a drop or a reset
  function automatic int clear_all(int clock);
    int count;

    count = 0;
    drop_cleared.delete();
    foreach (ref_settled[key]) begin
      if (ref_settled[key] && in_window(key / SLOT_SPAN, key % SLOT_SPAN, clock)) begin
        count++;
        drop_cleared[key] = 1'b1;
      end
    end
    ref_settled.delete();
    return count;
  endfunction

  // Settled bits of the unit by window index against the reference
  task automatic check_settled(int clock);
    for (int s = 0; s < GRIDS; s++) begin
      int slot;
      int w;

      if ((span_p[s] == 0) || (clock < span_first[s]) || (clock >= span_end[s])) begin
        continue;
      end
      slot = (clock - 1 - span_origin[s]) / span_p[s];
      w    = grid_w(s);
      settle_checks++;
      for (int k = 0; k < W_MAX; k++) begin
        bit want;

        want = (k < w) && settled_of(s, slot - w + k, clock);
        score(u_settle.settled_q[k] == want, $sformatf(
              "settled bit %0d is %0b, expected %0b for row block %0d of grid %0d",
              k,
              u_settle.settled_q[k],
              want,
              slot - w + k,
              s
              ));
      end
    end
  endtask

  function automatic void expect_start(int port_clock, int ctx, bit take);
    exp_start[port_clock+1] = 1'b1;
    exp_take[port_clock+1]  = take;
    exp_ctx[port_clock+1]   = ctx;
  endfunction

  // Idle from cycle 0 of slot g_last + W + 3
  function automatic int idle_clock(frame_m_t frame);
    return slot_clock(frame, frame.sf + frame.l - 1 + frame.w + 3) + 1;
  endfunction

  function automatic bit in_spans(int clock, ref int first[$], ref int last[$]);
    for (int n = 0; n < first.size(); n++) begin
      if ((clock >= first[n]) && (clock < last[n])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------
  cfg_t set_a;
  cfg_t set_b;
  cfg_t set_c;
  cfg_t set_d;
  cfg_t set_e;
  cfg_t set_f;
  cfg_t set_g;
  cfg_t set_h;
  cfg_t set_i;
  cfg_t set_j;
  cfg_t set_k;
  cfg_t set_l;
  cfg_t set_m;
  cfg_t set_n;

  function automatic void schedule_apply(int clock, cfg_t set, bit sync);
    apply_clock.push_back(clock);
    apply_set.push_back(set);
    apply_sync.push_back(sync);
  endfunction

  // Frame f alone on grid grid_id, started at clock origin with its own set
  function automatic int lone_frame(int f, int grid_id, int origin, cfg_t set);
    schedule_apply(origin - 8, set, 1'b0);
    frames[f] = make_frame(grid_id, origin, set, 0, next_ctx());
    expect_start(origin, frames[f].ctx, 1'b1);
    for (int pos = 0; pos < frames[f].l; pos++) begin
      send_position(f, pos, -1, -1, -1, -1);
    end
    expect_issues(f);
    busy_first.push_back(origin + 2);
    busy_end.push_back(idle_clock(frames[f]));
    span_first[grid_id]  = origin + 1;
    span_origin[grid_id] = origin;
    span_p[grid_id]      = int'(set.p);
    return idle_clock(frames[f]);
  endfunction

  int quarters[4];
  int p_ab;
  int p_c;

  function automatic void build();
    int g1;
    int g2;
    int dropped;
    int restart;
    int g4;
    int g5;
    int g6;
    int g7;
    int g8;
    int g9;
    int g10;
    int g11;
    int j_first;
    int q_ab;

    // Every Q once over sets a, b, c and e, and P from 8 where the beats allow
    quarters = '{1, 2, 3, 4};
    quarters.shuffle();
    q_ab = (quarters[0] > quarters[1]) ? quarters[0] : quarters[1];
    p_ab = ((4 * q_ab > P_MIN) ? 4 * q_ab : P_MIN) + $urandom_range(3);
    p_c = ((4 * quarters[2] > P_MIN) ? 4 * quarters[2] : P_MIN) +
        ($urandom_range(1) ? 0 : $urandom_range(6, 1));

    // Frames 0 and 1 run back to back, one of each protograph and of two sizes
    j_first = $urandom_range(J_MAX, J_MIN);
    set_a = make_set(4, fit_i(4, p_ab, 2), p_ab, 16, 3, j_first, quarters[0]);
    set_b = make_set(4, fit_i(4, p_ab, 3), p_ab, 20, 2, J_MIN + J_MAX - j_first, quarters[1]);
    set_c = make_set(W_MAX, fit_i(W_MAX, p_c, 2), p_c, 16, 3, $urandom_range(J_MAX, J_MIN),
                     quarters[2]);
    set_d = make_set(5, 1, 17, 18, 1, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_c.es = 1'b1;

    // Frame 1 is noise-free with early stopping, so the drops after it clear
    // settled bits of its last row blocks
    set_b.es = 1'b1;

    // Frame 0: start of frame in the first clock after reset
    g1 = 0;
    frames[0] = make_frame(0, g1, set_a, 0, next_ctx());
    schedule_apply(0, set_a, 1'b0);
    schedule_apply(slot_clock(frames[0], 2), set_b, 1'b0);
    expect_start(g1, frames[0].ctx, 1'b1);
    for (int pos = 0; pos < frames[0].l; pos++) begin
      send_position(0, pos, (pos == 2) ? 4 * frames[0].q - 3 : -1, (pos == 4) ? 0 : -1,
                    (pos == 7) ? 2 * frames[0].q + 1 : -1, (pos == 14) ? 2 * frames[0].q - 1 : -1);
    end
    expect_issues(0);

    // Frame 1: back to back, takes a set of the same W and P
    frames[0].noise = 30;
    frames[1] = make_frame(0, g1, set_b, 16, next_ctx());
    expect_start(slot_clock(frames[1], 16), frames[1].ctx, 1'b1);
    for (int pos = 0; pos < frames[1].l; pos++) begin
      send_position(1, pos, -1, -1, (pos == frames[1].l - 1) ? 4 * frames[1].q - 1 : -1,
                    ((pos == 3) && (4 * frames[1].q < p_ab)) ? 4 * frames[1].q : -1);
    end
    expect_issues(1);
    busy_first.push_back(g1 + 2);
    busy_end.push_back(idle_clock(frames[1]));
    schedule_apply(slot_clock(frames[1], 18), set_c, 1'b0);

    // A W and P change while busy drops the next frame and one more start
    dropped = slot_clock(frames[1], 36);
    exp_recon[dropped+1] = 1'b1;
    for (int slot = 0; slot < 4; slot++) begin
      for (int k = 0; k < 4 * quarters[2]; k++) begin
        put_beat(dropped + slot * p_ab + k, ((slot == 0) && (k == 0)) ? 2'b01 : 2'b00, 1'b0);
      end
    end
    beat_user[dropped+p_ab+1] = 2'b01;
    exp_recon[dropped+p_ab+2] = 1'b1;
    wait_first.push_back(dropped + 2);
    wait_end.push_back(idle_clock(frames[1]));

    span_first[0]  = g1 + 1;
    span_origin[0] = g1;
    span_p[0]      = p_ab;

    // Frame 2: realign to a new P and W = W_MAX in the first idle clock, where
    // tags of the old window are still in the history
    g2             = idle_clock(frames[1]) - 1;
    span_end[0]    = g2 + 1;
    span_first[1]  = g2 + 1;
    span_origin[1] = g2;
    span_p[1]      = p_c;
    frames[2]      = make_frame(1, g2, set_c, 0, next_ctx());
    frames[2].noise = 20;
    reset_clock    = slot_clock(frames[2], 52) + 5;
    release_clock  = reset_clock + 3;
    frames[2].stop = reset_clock;
    expect_start(g2, frames[2].ctx, 1'b1);
    for (int pos = 0; pos < frames[2].l; pos++) begin
      send_position(2, pos, (pos == 5) ? 4 * frames[2].q - 1 : -1, -1,
                    (pos == 15) ? 4 * frames[2].q - 1 : -1,
                    ((pos == 3) && (4 * frames[2].q < p_c)) ? p_c - 1 : -1);
    end
    expect_issues(2);
    schedule_apply(slot_clock(frames[2], 2), set_d, 1'b1);

    // Frames 3 and 6: SYNC_SET holds set D back, so the applied set runs
    // again, back to back, so three frames share the window at W = 16
    frames[3] = make_frame(1, g2, set_c, 16, next_ctx());
    frames[3].noise = 20;
    frames[3].stop = reset_clock;
    expect_start(slot_clock(frames[3], 16), frames[3].ctx, 1'b0);
    for (int pos = 0; pos < frames[3].l; pos++) begin
      send_position(3, pos, -1, -1, -1, -1);
    end
    frames[6] = make_frame(1, g2, set_c, 32, next_ctx());
    frames[6].noise = 20;
    frames[6].stop = reset_clock;
    expect_start(slot_clock(frames[6], 32), frames[6].ctx, 1'b0);
    for (int pos = 0; pos < frames[6].l; pos++) begin
      send_position(6, pos, -1, -1, -1, -1);
    end

    // Start of frame off the grid between frames
    put_beat(slot_clock(frames[2], 48) + 3, 2'b01, 1'b0);
    expect_error(slot_clock(frames[2], 48) + 3, CHECK_END);

    expect_issues(3);
    expect_issues(6);

    // The reset at slot 52 comes while row blocks of frame 6 are in the
    // window and drops everything in flight
    busy_first.push_back(g2 + 2);
    busy_end.push_back(reset_clock);
    span_end[1] = reset_clock;
    starts = 0;

    // Frame 4: reset set, start of frame in the first clock after the release
    restart = release_clock;
    frames[4] = make_frame(2, restart, CFG_RESET, 0, next_ctx());
    frames[4].noise = 30;
    expect_start(restart, frames[4].ctx, 1'b0);
    for (int pos = 0; pos < frames[4].l; pos++) begin
      send_position(4, pos, -1, -1, -1, -1);
    end
    expect_issues(4);
    busy_first.push_back(restart + 2);
    busy_end.push_back(idle_clock(frames[4]));
    span_first[2]  = restart + 1;
    span_origin[2] = restart;
    span_p[2]      = 16;

    // A start of frame with the decoder disabled is ignored
    disable_clock  = idle_clock(frames[4]) + 20;
    put_beat(disable_clock + 20, 2'b01, 1'b0);
    put_beat(disable_clock + 21, 2'b00, 1'b0);
    enable_clock = disable_clock + 60;

    // Frame 5: SYNC_SET takes a long-slot set at a start of frame marked new set
    set_e = make_set(W_MAX - 1, 3, 40, 16, 4, $urandom_range(J_MAX, J_MIN), quarters[3]);
    set_e.es = 1'b1;
    schedule_apply(enable_clock + 5, set_e, 1'b1);
    g4 = enable_clock + 20;
    span_end[2] = g4 + 1;
    frames[5] = make_frame(3, g4, set_e, 0, next_ctx());
    frames[5].noise = 25;
    expect_start(g4, frames[5].ctx, 1'b1);
    for (int pos = 0; pos < frames[5].l; pos++) begin
      send_position(5, pos, (pos == 9) ? 0 : -1, -1, -1, (pos == 10) ? 39 : -1);
    end
    beat_user[g4] = 2'b11;
    expect_issues(5);
    busy_first.push_back(g4 + 2);
    busy_end.push_back(idle_clock(frames[5]));
    span_first[3]  = g4 + 1;
    span_origin[3] = g4;
    span_p[3]      = 40;

    // Frames 7 to 10 at W = W_MAX, I = 2 and P = 16, where the last two steps
    // of pass 1 fall at cycles 0 and 1 of the next slot and the flags of index
    // 0 in pass 1 come after it has left. ES, I and the noise change from
    // frame to frame, so the window mixes them.
    set_f    = make_set(W_MAX, 2, 16, 16, 3, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_g    = make_set(W_MAX, 2, 16, 16, 2, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_h    = make_set(W_MAX, 1, 16, 16, 1, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_f.es = 1'b1;
    set_h.es = 1'b1;
    g5 = idle_clock(frames[5]) + 10;
    span_end[3] = g5 + 1;
    schedule_apply(g5 - 8, set_f, 1'b0);
    frames[7] = make_frame(4, g5, set_f, 0, next_ctx());
    expect_start(g5, frames[7].ctx, 1'b1);
    schedule_apply(slot_clock(frames[7], 2), set_g, 1'b0);
    frames[8] = make_frame(4, g5, set_g, 16, next_ctx());
    frames[8].noise = 30;
    expect_start(slot_clock(frames[8], 16), frames[8].ctx, 1'b1);
    schedule_apply(slot_clock(frames[7], 18), set_f, 1'b0);
    frames[9] = make_frame(4, g5, set_f, 32, next_ctx());
    frames[9].noise = 10;
    expect_start(slot_clock(frames[9], 32), frames[9].ctx, 1'b1);
    schedule_apply(slot_clock(frames[7], 34), set_h, 1'b0);
    frames[10] = make_frame(4, g5, set_h, 48, next_ctx());
    expect_start(slot_clock(frames[10], 48), frames[10].ctx, 1'b1);
    for (int f = 7; f <= 10; f++) begin
      for (int pos = 0; pos < frames[f].l; pos++) begin
        send_position(f, pos, -1, -1, -1, -1);
      end
      expect_issues(f);
    end
    busy_first.push_back(g5 + 2);
    busy_end.push_back(idle_clock(frames[10]));
    span_first[4]  = g5 + 1;
    span_origin[4] = g5;
    span_p[4]      = 16;

    // Frame 11: N = S = 7 at P = 14, so the last step of pass 1 falls at cycle
    // A - 1 of the next slot
    set_i    = make_set(7 * R, 2, 14, 24, 3, $urandom_range(J_MAX, J_MIN), $urandom_range(3, 1));
    set_i.es = 1'b1;
    g6 = idle_clock(frames[10]) + 10;
    span_end[4] = g6 + 1;
    g7 = lone_frame(11, 5, g6, set_i) + 10;
    frames[11].noise = 20;
    span_end[5] = g7 + 1;

    // Frame 12: N = S = 6 at P = 12, so the last step of pass 1 falls at cycle
    // A - 1 of its own slot
    set_j    = make_set(6 * R, 2, 12, 24, 2, $urandom_range(J_MAX, J_MIN), $urandom_range(3, 1));
    set_j.es = 1'b1;
    g8 = lone_frame(12, 6, g7, set_j) + 10;
    frames[12].noise = 20;
    span_end[6] = g8 + 1;

    // Frame 13: eight passes of four row blocks in a long slot
    set_k    = make_set(4, 8, 44, 16, 4, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_k.es = 1'b1;
    g9 = lone_frame(13, 7, g8, set_k) + 10;
    frames[13].noise = 15;
    span_end[7] = g9 + 1;

    // Frame 14: W = 8, I = 3 and P = 16 where the set fits, with few disturbs
    set_l    = make_set(8, fit_i(8, 16, 3), 16, 24, 3, $urandom_range(J_MAX, J_MIN),
                        $urandom_range(4, 1));
    set_l.es = 1'b1;
    g10 = lone_frame(14, 8, g9, set_l) + 10;
    frames[14].noise = 10;
    span_end[8] = g10 + 1;

    // Frame 15: W = W_MAX, I = 1 and P = 8, noise-free, so every issue after
    // the first visit of a row block can be skipped
    set_m    = make_set(W_MAX, 1, 8, 24, 2, $urandom_range(J_MAX, J_MIN), $urandom_range(2, 1));
    set_m.es = 1'b1;
    g11 = lone_frame(15, 9, g10, set_m) + 10;
    span_end[9] = g11 + 1;

    // Frame 16: W = 8, I = 2 and P = 16, noise-free, for section 12.4
    set_n    = make_set(8, 2, 16, 32, 3, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1));
    set_n.es = 1'b1;
    end_clock = lone_frame(16, 10, g11, set_n) + 50;
    span_end[10] = end_clock;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  int applies_done;
  bit took;
  bit [R-1:0] want_skip;

  issue_t     prev_issue[R];
  group_hot_t prev_hot  [R];
  bit         prev_known[R];

  task automatic drive(int clock);
    line_valid = beat_valid.exists(clock) && (clock < reset_clock || clock >= release_clock);
    line_data  = line_valid ? beat_data[clock] : '0;
    line_user  = line_valid ? beat_user[clock] : '0;
    line_last  = line_valid ? beat_last[clock] : 1'b0;

    if (took) begin
      ctrl.pending_valid = 1'b0;
    end
    if ((applies_done < apply_clock.size()) && (clock >= apply_clock[applies_done])) begin
      ctrl.pending_valid = 1'b1;
      ctrl.pending       = apply_set[applies_done];
      ctrl.sync_set      = apply_sync[applies_done];
      applies_done++;
    end
    // The register file drops its pending set at reset
    if (clock == reset_clock) begin
      ctrl.pending_valid = 1'b0;
      ctrl.sync_set      = 1'b0;
    end
    for (int p = 0; p < R; p++) begin
      flags[p] = flags_at.exists(clock * R + p) ? flags_at[clock*R+p] : '0;
    end
    ctrl.enable      = !((clock >= disable_clock) && (clock < enable_clock));
    ctrl.enable_next = !((clock + 1 >= disable_clock) && (clock + 1 < enable_clock));
  endtask

  task automatic check(int clock);
    bit in_reset;

    in_reset = (clock >= reset_clock) && (clock < release_clock);

    // Grid
    for (int s = 0; s < GRIDS; s++) begin
      if ((span_p[s] != 0) && (clock >= span_first[s]) && (clock < span_end[s])) begin
        score(
            int'(grid.cycle) == wrap(clock - 1 - span_origin[s], span_p[s]), $sformatf(
            "grid cycle %0d, expected %0d", grid.cycle, wrap(clock - 1 - span_origin[s], span_p[s])
            ));
      end
    end

    // Commit
    if (exp_commit.exists(clock)) begin
      score(commit.valid && (commit.bank == exp_commit[clock].bank), $sformatf(
            "commit valid %0b bank %0d, expected bank %0d",
            commit.valid,
            commit.bank,
            exp_commit[clock].bank
            ));
      score(commit.post == exp_commit[clock].post, "commit posteriors differ");
      score(commit.hot == bank_hot(exp_commit[clock].bank), "commit select copies differ");
    end else begin
      score(!commit.valid, "unexpected commit");
    end

    // Early stopping, from the bits after every flag known at clock - 1
    for (int p = 0; p < R; p++) begin
      int key;
      bit settled;
      bit pending;

      key          = clock * R + p;
      want_skip[p] = 1'b0;
      if (!exp_issue.exists(key) || in_reset) begin
        continue;
      end
      settled = settled_of(exp_grid[key], exp_block[key], clock - 1);
      pending = pending_of(exp_grid[key], exp_block[key], clock);
      want_skip[p] = exp_es[key] && settled && !pending;
      if (exp_es[key] && settled && pending) begin
        cover_pending++;
      end
      if (exp_es[key] && exp_issue[key].first) begin
        cover_first++;
      end
      if (exp_es[key] && (drop_clock == clock - 1) &&
          drop_cleared.exists(block_key(exp_grid[key], exp_block[key]))) begin
        cover_drop_next++;
      end
    end

    // Issues, one check for each processor
    for (int p = 0; p < R; p++) begin
      int key;

      key = clock * R + p;

      // A register that loads no valid issue holds every field
      if (!issue[p].valid && prev_known[p] && !in_reset) begin
        issue_t held;
        issue_t fields;

        held         = prev_issue[p];
        fields       = issue[p];
        held.valid   = 1'b0;
        fields.valid = 1'b0;
        score((fields == held) && (issue_hot[p] == prev_hot[p]), $sformatf(
              "processor %0d issue register changed without a valid issue", p));
      end
      prev_issue[p] = issue[p];
      prev_hot[p]   = issue_hot[p];
      prev_known[p] = !in_reset && (clock != reset_clock);

      if (exp_issue.exists(key) && want_skip[p]) begin
        score(!issue[p].valid && skipped[p], $sformatf(
              "processor %0d valid %0b skipped %0b, expected a skip of row block %0d pass %0d at cycle %0d",
              p,
              issue[p].valid,
              skipped[p],
              exp_block[key],
              exp_pass[key],
              exp_cycle[key]
              ));
        cover_skips++;
        if (exp_cycle[key] >= exp_p[key]) begin
          cover_boundary++;
        end
        if (exp_iter[key] == 1) begin
          cover_single++;
        end
      end else if (exp_issue.exists(key)) begin
        issue_t     want;
        group_hot_t want_hot;
        int         g;

        want     = exp_issue[key];
        want_hot = group_hot(want.sel);
        g        = exp_grid[key];
        score(!skipped[p], $sformatf(
              "processor %0d skipped row block %0d pass %0d at cycle %0d",
              p,
              exp_block[key],
              exp_pass[key],
              exp_cycle[key]
              ));
        score(issue[p].valid && (issue[p].first == want.first), $sformatf(
              "processor %0d issue valid %0b first %0b, expected row block %0d first %0b",
              p,
              issue[p].valid,
              issue[p].first,
              exp_block[key],
              want.first
              ));
        if (!entry_known[g]) begin
          entry_known[g]  = 1'b1;
          entry_offset[g] = wrap(int'(issue[p].entry) - exp_block[key], W_MAX);
        end
        score(int'(issue[p].entry) == wrap(exp_block[key] + entry_offset[g], W_MAX), $sformatf(
              "processor %0d issue entry %0d for row block %0d", p, issue[p].entry, exp_block[key]
              ));
        for (int k = 0; k < GROUPS; k++) begin
          for (int c = 0; c < COLS; c++) begin
            score(
                (issue[p].edges[k][c].present == want.edges[k][c].present) &&
                  (issue[p].edges[k][c].pinned == want.edges[k][c].pinned),
                $sformatf(
                "row block %0d group %0d column %0d present %0b pinned %0b, expected %0b %0b",
                exp_block[key],
                k,
                c,
                issue[p].edges[k][c].present,
                issue[p].edges[k][c].pinned,
                want.edges[k][c].present,
                want.edges[k][c].pinned
                ));
            if (want.edges[k][c].present) begin
              score(
                  (issue[p].edges[k][c].shift == want.edges[k][c].shift) &&
                    (issue[p].sel[k] == want.sel[k]),
                  $sformatf(
                  "row block %0d group %0d column %0d shift %0d sel %0d, expected %0d %0d",
                  exp_block[key],
                  k,
                  c,
                  issue[p].edges[k][c].shift,
                  issue[p].sel[k],
                  want.edges[k][c].shift,
                  want.sel[k]
                  ));
              score(issue_hot[p][k][c] == want_hot[k][c], $sformatf(
                    "row block %0d group %0d column %0d select copies unlike sel %0d",
                    exp_block[key],
                    k,
                    c,
                    want.sel[k]
                    ));
            end
          end
        end
      end else begin
        score(!issue[p].valid && !skipped[p], $sformatf(
              "unexpected issue or skip on processor %0d", p));
      end
    end

    // Visits draw their flags, and only a write-back that lands before a
    // reset raises them
    for (int p = 0; p < R; p++) begin
      int key;

      key = clock * R + p;
      if (!exp_issue.exists(key) || in_reset) begin
        continue;
      end
      block_issues[block_key(exp_grid[key], exp_block[key])]++;
      if (skipped[p]) begin
        block_skips[block_key(exp_grid[key], exp_block[key])]++;
      end
      if (issue[p].valid) begin
        visit_m_t v;

        v.clock   = clock;
        v.grid_id = exp_grid[key];
        v.block   = exp_block[key];
        v.disturb = ($urandom_range(99) < frames[exp_frame[key]].noise);
        ref_visits.push_back(v);
        if ((clock + D < frames[exp_frame[key]].stop) &&
            !((clock < reset_clock) && (clock + D >= reset_clock))) begin
          flags_at[(clock+D)*R+p] = '{valid: 1'b1, disturb: v.disturb};
        end
      end
    end
    if ((R > 1) && (skipped != '0) && ((issue[0].valid || issue[R-1].valid))) begin
      cover_mixed++;
    end

    // Settled bits after the flags known in this clock, then the clear of a
    // drop in the previous clock
    if (clock == reset_clock) begin
      cover_reset += clear_all(clock - 1);
      ref_visits.delete();
      ref_disturbs.delete();
      drop_last = 1'b0;
    end else if (!in_reset) begin
      settle_update(clock);
      check_settled(clock);
      if (drop_last) begin
        cover_drop += clear_all(clock);
        drop_clock = clock;
      end
      drop_last = status.recon_drop;
    end

    // Tags and exits
    if (exp_tag.exists(clock)) begin
      score(tag.strobe && (tag == exp_tag[clock]), $sformatf(
            "tag %p, expected %p", tag, exp_tag[clock]));
    end else begin
      score(!(tag.strobe && tag.valid), "unexpected valid tag");
    end

    if (exp_exit.exists(clock)) begin
      score(exit_req == exp_exit[clock], $sformatf("exit %p, expected %p", exit_req, exp_exit[clock]
            ));
      score(exit_hot == bank_hot(exp_exit[clock].bank), $sformatf(
            "exit select unlike bank %0d", exp_exit[clock].bank));
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          edge_t want;

          want = model_edge(frames[0], 0, 0, 0);
          for (int f = 0; f < FRAMES; f++) begin
            if ((frames[f].p != 0) && (frames[f].ctx == int'(exit_req.ctx)) && (clock < frames[f].stop) && (clock >= slot_clock(
                    frames[f], frames[f].sf
                )) && (clock < slot_clock(
                    frames[f], frames[f].sf + frames[f].l + frames[f].w + 3
                ))) begin
              want = model_edge(frames[f], int'(exit_req.pos), j, c);
            end
          end
          score(
              (query_edges[j][c].present == want.present) &&
                (query_edges[j][c].pinned == want.pinned) &&
                (!want.present || (query_edges[j][c].shift == want.shift)),
              $sformatf("query offset %0d column %0d of position %0d", j, c, exit_req.pos));
        end
      end
    end else begin
      score(!exit_req.valid, "unexpected exit");
    end

    // Status
    score(status.cadence_err == exp_err.exists(clock), $sformatf(
          "cadence error %0b, expected %0b", status.cadence_err, exp_err.exists(clock)));
    score(status.recon_drop == exp_recon.exists(clock), $sformatf(
          "recon drop %0b, expected %0b", status.recon_drop, exp_recon.exists(clock)));
    score(status.frame_start == exp_start.exists(clock), $sformatf(
          "frame start %0b, expected %0b", status.frame_start, exp_start.exists(clock)));
    if (exp_start.exists(clock)) begin
      score((status.take == exp_take[clock]) && (int'(frame_start.ctx) == exp_ctx[clock]),
            $sformatf(
            "take %0b ctx %0b, expected %0b %0d",
            status.take,
            frame_start.ctx,
            exp_take[clock],
            exp_ctx[clock]
            ));
    end else begin
      score(!status.take, "take without a frame start");
    end
    score(status.idle == (in_reset || !in_spans(clock, busy_first, busy_end)), $sformatf(
          "idle %0b", status.idle));
    score(status.wait_idle == in_spans(clock, wait_first, wait_end), $sformatf(
          "wait for idle %0b", status.wait_idle));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    rst_n             = 1'b0;
    line_valid        = 1'b0;
    line_data         = '0;
    line_user         = '0;
    line_last         = 1'b0;
    ctrl              = '0;
    ctrl.enable       = 1'b1;
    ctrl.enable_next  = 1'b1;
    flags             = '0;
    drop_clock        = -1;
    drop_last         = 1'b0;
    passed            = 0;
    failed            = 0;
    starts            = 0;
    applies_done      = 0;
    took              = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      frames[f].p = 0;
    end
    for (int s = 0; s < GRIDS; s++) begin
      span_p[s] = 0;
    end
    build();

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    now   = 0;
    drive(now);

    while (now < end_clock) begin
      @(posedge clk);
      now++;
      #1;
      if (now == reset_clock) begin
        rst_n = 1'b0;
      end
      if (now == release_clock) begin
        rst_n = 1'b1;
      end
      drive(now);
      @(negedge clk);
      check(now);
      took = status.take;
    end

    $display("dmg_control_tb: M=%0d, J of sets a to e %0d %0d %0d %0d %0d", M, set_a.j, set_b.j,
             set_c.j, set_d.j, set_e.j);
    $display("dmg_control_tb: M=%0d, Z of sets a, b, c and e %0d %0d %0d %0d, P %0d %0d %0d %0d",
             M, set_a.z, set_b.z, set_c.z, set_e.z, set_a.p, set_b.p, set_c.p, set_e.p);
    $display("dmg_control_tb: M=%0d R=%0d, W of sets a, c and e %0d %0d %0d", M, R, set_a.w,
             set_c.w, set_e.w);
    $display("dmg_control_tb: M=%0d, %0d issues and %0d commits expected", M, exp_issue.size(),
             exp_commit.size());
    $display(
        "dmg_control_tb: M=%0d R=%0d, %0d skips, %0d after the slot end, %0d of I = 1, %0d steps mixed",
        M, R, cover_skips, cover_boundary, cover_single, cover_mixed);
    $display(
        "dmg_control_tb: M=%0d R=%0d, %0d runs for a pending neighbour, %0d gains blocked, %0d flags after the row block left",
        M, R, cover_pending, cover_blocked, cover_left);
    $display(
        "dmg_control_tb: M=%0d R=%0d, %0d bits cleared by drops, %0d issues after a drop, %0d by the reset, %0d first visits, settled bits compared in %0d clocks",
        M, R, cover_drop, cover_drop_next, cover_reset, cover_first, settle_checks);

    // Section 12.4: at W = 8, I = 2 and P = 16 with R = 2, a row block of a
    // noise-free frame away from its edges is skipped 13 times of 16
    if (R == 2) begin
      for (int pos = 8; pos < frames[16].l - 8; pos++) begin
        int key;

        key = block_key(frames[16].grid_id, frames[16].sf + pos);
        score(block_issues[key] == 16 && block_skips[key] == 13, $sformatf(
              "row block %0d of the noise-free frame skipped %0d of %0d",
              pos,
              block_skips[key],
              block_issues[key]
              ));
      end
    end

    // Every early-stopping case must have been met
    score(cover_skips != 0, "no issue skipped");
    score(cover_boundary != 0, "no skip in cycles 0 to A - 1 of the next slot");
    score(cover_single != 0, "no skip of a frame with I = 1");
    score(cover_pending != 0, "no settled issue run for a pending neighbour");
    score(cover_blocked != 0, "no gain blocked by an earlier disturb");
    score(cover_left != 0, "no flags dropped after their row block left");
    score(cover_drop != 0, "no settled bit cleared by a reconfiguration drop");
    score(cover_drop_next != 0, "no issue in the clock after a drop that cleared its bit");
    score(cover_reset != 0, "no settled bit cleared by the reset");
    score(cover_first != 0, "no first visit of a frame with ES = 1");
    if (R > 1) begin
      score(cover_mixed != 0, "no step where one processor skips while another issues");
    end

    if (failed != 0) begin
      $error("dmg_control_tb failed");
    end
    $display("dmg_control_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
