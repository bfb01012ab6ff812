// =============================================================================
// dmg_delta_writeback_tb.sv : write-back and LLR store unit testbench
// =============================================================================

module dmg_delta_writeback_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int LIMIT = 127;
  localparam int DELTA_LIMIT = 62;
  localparam int REPORT_MAX = 20;
  localparam int LAG = D - 1;  // issue to write-back request

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                 clk;
  logic                                                 rst_n;
  commit_t                                              commit;
  group_sel_t [     R-1:0]                              issue_sel;
  group_hot_t [     R-1:0]                              issue_hot;
  post_t      [     R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] issue_data;
  group_sel_t [     R-1:0]                              wb_sel;
  group_hot_t [     R-1:0]                              wb_hot;
  post_t      [     R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_data;
  logic       [     R-1:0][GROUPS-1:0][COLS-1:0]        wb_we;
  group_hot_t [     R-1:0]                              wb_enable;
  post_t      [     R-1:0][GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata;
  logic       [BANK_W-1:0]                              exit_bank;
  bank_hot_t                                            exit_hot;
  position_t                                            exit_data;
  issue_t     [     R-1:0]                              issue;
  wb_req_t    [     R-1:0]                              req;
  visit_flags_t [   R-1:0]                              flags;

  dmg_llr_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .commit    (commit),
      .issue_sel (issue_sel),
      .issue_hot (issue_hot),
      .issue_data(issue_data),
      .wb_sel    (wb_sel),
      .wb_hot    (wb_hot),
      .wb_data   (wb_data),
      .wb_enable (wb_enable),
      .wb_wdata  (wb_wdata),
      .exit_bank (exit_bank),
      .exit_hot  (exit_hot),
      .exit_data (exit_data)
  );

  dmg_delta_writeback u_writeback (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .req      (req),
      .wb_sel   (wb_sel),
      .wb_hot   (wb_hot),
      .wb_data  (wb_data),
      .wb_we    (wb_we),
      .wb_enable(wb_enable),
      .wb_wdata (wb_wdata),
      .flags    (flags)
  );

  // Every bank as it stands, for the check of the whole store after each clock
  position_t bank_now[NB];

  for (genvar b = 0; b < NB; b++) begin : g_peek
    for (genvar c = 0; c < COLS; c++) begin : g_col
      assign bank_now[b][c] = u_store.g_bank[b].g_col[c].column_q;
    end
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Bank b holds position columns model[b][c][n]. A tail bank keeps its
  // information column at +127 and every edge into it is pinned. The writes of
  // a cycle are applied to next[][][] processor by processor, older row block
  // first, so a posterior that both update becomes sat(sat(λ + δ0) + δ1).
  int model           [  NB] [  COLS] [     M];
  int next            [  NB] [  COLS] [     M];
  bit written         [  NB] [  COLS];
  bit committed       [  NB];
  bit tail            [  NB];

  // Writes of the cycle being driven, by row block
  bit own_we          [   R] [GROUPS] [  COLS];
  int own_bank        [   R] [GROUPS];
  int delta           [   R] [GROUPS] [  COLS] [   M];

  // Steps issued and not yet written back, in a ring of D - 1 slots. The
  // slot of the step due in a cycle takes the step issued in that cycle.
  bit step_valid      [ LAG] [     R];
  int step_bank       [ LAG] [     R] [GROUPS];
  bit step_present    [ LAG] [     R] [GROUPS] [COLS];
  bit step_pinned     [ LAG] [     R] [GROUPS] [COLS];
  int step_delta      [ LAG] [     R] [GROUPS] [COLS] [M];
  int step_quarter    [ LAG] [     R];
  bit step_read       [ LAG] [     R];
  int step_mode       [ LAG];
  int slot;

  // Quarter of each request and the flags due one clock after the write-back
  int own_quarter     [   R];
  visit_flags_t [R-1:0] flags_next;
  visit_flags_t [R-1:0] flags_want;
  int due_mode;

  // Banks of the issue being driven, and the last write-back select of each
  // processor, which an idle processor keeps
  int issue_bank      [   R] [GROUPS];
  int last_bank       [   R] [GROUPS];

  // Port writes that the pair order asks for
  bit port_we         [   R] [GROUPS] [  COLS];
  int port_data       [   R] [GROUPS] [  COLS] [   M];

  bit commit_due;
  bit commit_tail;
  int commit_bank;
  int commit_data     [COLS] [     M];

  int previous_bank   [   R] [GROUPS];

  int passed;
  int failed;
  int cycles;

  // Coverage of the interesting cases
  int hits_high;
  int hits_low;
  int hits_pinned;
  int hits_absent;
  int hits_same_bank;
  int hits_idle;
  int hits_tail_small;
  int hits_shared;
  int hits_unshared;
  int hits_stale;
  int hits_idle_issue;
  int hits_alone;
  int hits_order_high;
  int hits_order_low;
  int hits_clean;
  int hits_read_only;
  int hits_above_only;
  int hits_flip_written;
  int hits_zero_written;
  int hits_magnitude;
  int hits_absent_masked;
  int hits_pinned_clear;
  int hits_bubble;
  int hits_idle_visit;
  int hits_one_side   [   R];
  int hits_shared_both;
  int hits_alone_change;
  int hits_flip_back;
  int hits_joint_flip;
  int hits_idle_read;

  // Deltas of a step, steered at its write-back from the values it meets
  typedef enum int {
    STEER_NONE,
    STEER_KEEP,
    STEER_ABOVE,
    STEER_ONE,
    STEER_ZERO,
    STEER_BACK,
    STEER_JOINT,
    STEER_MODES
  } steer_e;

  function automatic int saturate(int value);
    if (value > LIMIT) begin
      return LIMIT;
    end
    if (value < -LIMIT) begin
      return -LIMIT;
    end
    return value;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void score(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_MAX) begin
        $error("cycle %0d: %s", cycles, what);
      end
    end
  endfunction

  function automatic int bank_of(int group, int sel);
    return sel * GROUPS + group;
  endfunction

  // Banks of row block t, positions t - 3 to t, one in each group
  function automatic int row_block_bank(int newest, int group);
    for (int j = 0; j < DL; j++) begin
      int bank;

      bank = (newest - j + NB) % NB;
      if (bank % GROUPS == group) begin
        return bank;
      end
    end
    return group;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int delta_value(int mode);
    case (mode)
      0:       return pick(-DELTA_LIMIT, DELTA_LIMIT);
      1:       return ($urandom_range(1) != 0) ? DELTA_LIMIT : -DELTA_LIMIT;
      2:       return DELTA_LIMIT;
      3:       return -DELTA_LIMIT;
      default: return pick(-3, 3);
    endcase
  endfunction

  function automatic int post_value(int mode);
    case (mode)
      0:       return pick(-LIMIT, LIMIT);
      1:       return pick(LIMIT - 30, LIMIT);
      2:       return pick(-LIMIT, -LIMIT + 30);
      3:       return ($urandom_range(1) != 0) ? LIMIT : -LIMIT;
      default: return pick(-31, 31);
    endcase
  endfunction

  // Field by field, because a fill of the whole request is wider than some
  // tools accept at M = 256
  task automatic clear_request(int p);
    req[p].valid      = 1'b0;
    req[p].quarter    = '0;
    req[p].read_unsat = 1'b0;
    req[p].sel        = '0;
    req[p].hot   = group_hot('0);
    req[p].edges = '0;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        req[p].delta[k][c] = '0;
      end
    end
  endtask

  // Edge of an idle processor, at the issue or at the write-back
  function automatic edge_t idle_edge();
    edge_t value;
    value.present = 1'($urandom_range(1));
    value.pinned  = 1'($urandom_range(1));
    value.shift   = shift_t'($urandom);
    return value;
  endfunction

  // Banks of each processor for one issue. A pair is row blocks t and t + 1,
  // which share the banks of positions t - 2 to t, or the selects are drawn
  // at random, or every group is shared. An idle processor carries a select
  // that may equal the other's.
  task automatic draw_banks(int kind, bit valid[R]);
    int newest;

    newest = pick(0, NB - 1);
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        int bank;

        case (kind)
          0: bank = row_block_bank(newest + p, k);
          1: bank = bank_of(k, pick(0, GROUP_BANKS - 1));
          2: bank = (p == 0) ? bank_of(k, pick(0, GROUP_BANKS - 1)) : issue_bank[0][k];
          default:
          bank = ($urandom_range(1) != 0) ? previous_bank[p][k] :
              bank_of(k, pick(0, GROUP_BANKS - 1));
        endcase
        if (!valid[p] && R > 1 && $urandom_range(1) != 0) begin
          bank = (p == 0) ? bank_of(k, pick(0, GROUP_BANKS - 1)) : issue_bank[0][k];
        end
        if (bank == previous_bank[p][k]) begin
          hits_same_bank++;
        end
        previous_bank[p][k] = bank;
        issue_bank[p][k]    = bank;
      end
    end

    // Processor 0 idle on the select that processor 1 writes
    if (R > 1 && !valid[0] && valid[1] && $urandom_range(1) != 0) begin
      for (int k = 0; k < GROUPS; k++) begin
        issue_bank[0][k]    = issue_bank[1][k];
        previous_bank[0][k] = issue_bank[1][k];
      end
    end
  endtask

  // Issue of one step into the free slot of the ring. The edges of a valid
  // issue follow the banks as they stand, those of an idle one are drawn at
  // random.
  task automatic draw_issue(bit allow, bit force_valid);
    bit valid   [R];
    int kind;
    bit opposite;
    int high;

    for (int p = 0; p < R; p++) begin
      valid[p] = force_valid || (allow && ($urandom_range(7) != 0));
      if (!valid[p]) begin
        hits_idle++;
      end
    end
    kind = pick(0, 3);
    draw_banks(kind, valid);

    // Deltas of opposite extremes on a pair, so that a shared posterior near
    // a limit is pushed past it by one row block and back by the other
    opposite = (R > 1) && ($urandom_range(2) == 0);
    high     = $urandom_range(1);

    // Row blocks that share a bank are of one frame, with one Z
    step_mode[slot] = (pick(0, 2) == 0) ? int'(STEER_NONE) : pick(STEER_KEEP, STEER_MODES - 1);
    for (int p = 0; p < R; p++) begin
      bit shared;

      shared = 1'b0;
      for (int q = 0; q < p; q++) begin
        for (int k = 0; k < GROUPS; k++) begin
          shared = shared || (issue_bank[p][k] == issue_bank[q][k]);
        end
      end
      step_quarter[slot][p] = shared ? step_quarter[slot][0] : pick(0, QUARTERS - 1);
      step_read[slot][p] = (step_mode[slot] == STEER_NONE) ? ($urandom_range(1) == 1) :
          ($urandom_range(4) == 0);
    end

    for (int p = 0; p < R; p++) begin
      step_valid[slot][p] = valid[p];
      issue[p].valid      = valid[p];
      issue[p].first      = 1'($urandom_range(1));
      issue[p].entry      = ENTRY_W'($urandom);
      issue[p].quarter    = quarter_t'(step_quarter[slot][p]);
      issue[p].forward    = '0;
      for (int k = 0; k < GROUPS; k++) begin
        int bank;

        bank                  = issue_bank[p][k];
        step_bank[slot][p][k] = bank;
        issue[p].sel[k]       = GSEL_W'(bank / GROUPS);
        for (int c = 0; c < COLS; c++) begin
          int    mode;
          edge_t value;

          if (valid[p]) begin
            value.present = committed[bank] && ($urandom_range(3) != 0);
            value.pinned  = (c == 0 && tail[bank]) || (!value.present && ($urandom_range(3) == 0));
            value.shift   = shift_t'($urandom);
          end else begin
            value = idle_edge();
          end
          issue[p].edges[k][c]        = value;
          step_present[slot][p][k][c] = value.present;
          step_pinned[slot][p][k][c]  = value.pinned;

          // Deltas, drawn at the issue and applied at the write-back
          mode                        = pick(0, 4);
          if (opposite) begin
            mode = ((p == 0) == (high != 0)) ? 2 : 3;
          end
          for (int n = 0; n < M; n++) begin
            step_delta[slot][p][k][c][n] = delta_value(mode);
          end
        end
      end
    end

    // An idle issue on the bank of a valid one, with edges that would write
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        int other;

        other = R - 1 - p;
        if (R > 1 && !valid[p] && valid[other] && issue_bank[p][k] == issue_bank[other][k] &&
            issue[p].edges[k][0].present && !issue[p].edges[k][0].pinned) begin
          hits_idle_issue++;
        end
      end
    end
  endtask

  // Requests of the step issued D - 1 cycles before. An idle processor keeps
  // its last select, or carries the other's or one at random, with edges and
  // deltas drawn at random.
  task automatic present_due();
    due_mode = step_mode[slot];
    for (int p = 0; p < R; p++) begin
      clear_request(p);
      req[p].valid = step_valid[slot][p];
      if (step_valid[slot][p]) begin
        own_quarter[p]    = step_quarter[slot][p];
        req[p].read_unsat = step_read[slot][p];
      end else begin
        own_quarter[p]    = pick(0, QUARTERS - 1);
        req[p].read_unsat = 1'($urandom_range(1));
      end
      req[p].quarter = quarter_t'(own_quarter[p]);
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        int bank;
        int other;
        int choice;

        other  = R - 1 - p;
        choice = pick(0, 2);
        if (step_valid[slot][p]) begin
          bank = step_bank[slot][p][k];
          last_bank[p][k] = bank;
        end else begin
          case (choice)
            0:       bank = last_bank[p][k];
            1:       bank = step_valid[slot][other] ? step_bank[slot][other][k] : last_bank[p][k];
            default: bank = bank_of(k, pick(0, GROUP_BANKS - 1));
          endcase
        end
        own_bank[p][k] = bank;
        req[p].sel[k]  = GSEL_W'(bank / GROUPS);
      end
      req[p].hot = group_hot(req[p].sel);

      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          if (step_valid[slot][p]) begin
            req[p].edges[k][c].present = step_present[slot][p][k][c];
            req[p].edges[k][c].pinned = step_pinned[slot][p][k][c];
            req[p].edges[k][c].shift = shift_t'($urandom);
            own_we[p][k][c] = step_present[slot][p][k][c] && !step_pinned[slot][p][k][c];
            if (!step_present[slot][p][k][c]) begin
              hits_absent++;
            end else if (step_pinned[slot][p][k][c]) begin
              hits_pinned++;
            end
            for (int n = 0; n < M; n++) begin
              delta[p][k][c][n] = step_delta[slot][p][k][c][n];
            end
          end else begin
            req[p].edges[k][c] = idle_edge();
            own_we[p][k][c]    = 1'b0;
            for (int n = 0; n < M; n++) begin
              delta[p][k][c][n] = delta_value(0);
            end
          end
          for (int n = 0; n < M; n++) begin
            req[p].delta[k][c][n] = delta_t'(delta[p][k][c][n]);
          end
        end
      end
    end
  endtask

  // A bank that a step in flight reads with a present edge keeps its tail
  // state through a commit, so the pinned flags that were issued still hold
  // when the step lands.
  function automatic bit in_flight(int bank);
    for (int s = 0; s < LAG; s++) begin
      for (int p = 0; p < R; p++) begin
        for (int k = 0; k < GROUPS; k++) begin
          for (int c = 0; c < COLS; c++) begin
            if (step_valid[s][p] && step_bank[s][p][k] == bank && step_present[s][p][k][c]) begin
              return 1'b1;
            end
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit steps_pending();
    for (int s = 0; s < LAG; s++) begin
      for (int p = 0; p < R; p++) begin
        if (step_valid[s][p]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic flush_steps();
    for (int s = 0; s < LAG; s++) begin
      for (int p = 0; p < R; p++) begin
        step_valid[s][p] = 1'b0;
      end
    end
  endtask

  // A delta that keeps the sign of a stored value, in the pair too
  function automatic int keep_delta(int lambda);
    return (lambda < 0) ? -pick(0, DELTA_LIMIT) : pick(0, DELTA_LIMIT);
  endfunction

  // A delta that takes a value of at most 61 across zero
  function automatic int cross_delta(int lambda);
    return (lambda < 0) ? DELTA_LIMIT : -DELTA_LIMIT;
  endfunction

  function automatic bit crossable(int lambda);
    return (lambda >= -DELTA_LIMIT) && (lambda < DELTA_LIMIT);
  endfunction

  // Steers the deltas of the landing step from the values stored now. All
  // but STEER_NONE keep every sign below Z, and then STEER_ABOVE crosses
  // signs at and above Z only, STEER_ONE one sign below Z, STEER_ZERO writes
  // a positive posterior below Z as 0, STEER_BACK takes a posterior of a
  // shared column across zero with the first delta and back with the second,
  // and STEER_JOINT takes one across with the two together.
  task automatic steer_deltas();
    int  pair_k;
    int  pair_c;
    bit  found;

    if (due_mode == STEER_NONE) begin
      return;
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          if (own_we[p][k][c]) begin
            int size;

            size = QUARTER * (own_quarter[p] + 1);
            for (int n = 0; n < M; n++) begin
              int lambda;

              lambda = model[own_bank[p][k]][c][n];
              delta[p][k][c][n] = keep_delta(lambda);
              if ((due_mode == STEER_ABOVE) && (n >= size) && crossable(lambda)) begin
                delta[p][k][c][n] = (p == 0) ? cross_delta(lambda) : 0;
              end
            end
          end
        end
      end
    end

    if (due_mode == STEER_ONE || due_mode == STEER_ZERO) begin
      int p;
      int k;
      int c;

      p = pick(0, R - 1);
      k = pick(0, GROUPS - 1);
      c = pick(0, COLS - 1);
      if (own_we[p][k][c]) begin
        int n;
        int lambda;
        bit steered;

        n       = pick(0, QUARTER * (own_quarter[p] + 1) - 1);
        lambda  = model[own_bank[p][k]][c][n];
        steered = 1'b0;
        if (due_mode == STEER_ONE && crossable(lambda)) begin
          delta[p][k][c][n] = cross_delta(lambda);
          steered = 1'b1;
        end
        if (due_mode == STEER_ZERO && lambda > 0 && lambda <= DELTA_LIMIT) begin
          delta[p][k][c][n] = -lambda;
          steered = 1'b1;
        end
        if (steered) begin
          for (int q = 0; q < R; q++) begin
            for (int j = 0; j < GROUPS; j++) begin
              if ((q != p) && own_we[q][j][c] && (own_bank[q][j] == own_bank[p][k])) begin
                delta[q][j][c][n] = 0;
              end
            end
          end
        end
      end
    end

    // A column of one bank that both row blocks write
    found = 1'b0;
    if (R > 1) begin
      for (int k = 0; k < GROUPS && !found; k++) begin
        for (int c = 0; c < COLS && !found; c++) begin
          if (own_we[0][k][c] && own_we[R-1][k][c] && (own_bank[0][k] == own_bank[R-1][k])) begin
            found  = 1'b1;
            pair_k = k;
            pair_c = c;
          end
        end
      end
    end
    if (found && (due_mode == STEER_BACK || due_mode == STEER_JOINT)) begin
      int n;
      int lambda;

      n      = pick(0, QUARTER * (own_quarter[0] + 1) - 1);
      lambda = model[own_bank[0][pair_k]][pair_c][n];
      if (due_mode == STEER_BACK && crossable(lambda)) begin
        delta[0][pair_k][pair_c][n]   = cross_delta(lambda);
        delta[R-1][pair_k][pair_c][n] = -cross_delta(lambda);
      end else if (due_mode == STEER_JOINT && lambda >= -60 && lambda <= 60) begin
        // Neither delta alone crosses zero, the two together do
        if (lambda >= 0) begin
          delta[0][pair_k][pair_c][n]   = -(lambda / 2);
          delta[R-1][pair_k][pair_c][n] = -(lambda - lambda / 2 + 1);
        end else begin
          delta[0][pair_k][pair_c][n]   = (-lambda - 1) / 2;
          delta[R-1][pair_k][pair_c][n] = -lambda - (-lambda - 1) / 2;
        end
      end
    end

    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          for (int n = 0; n < M; n++) begin
            req[p].delta[k][c][n] = delta_t'(delta[p][k][c][n]);
          end
        end
      end
    end
  endtask

  // Flags of each landing visit, from the specification: the read flag of a
  // valid row block, or a lane below Z of a column that it writes whose bit 7
  // differs before the step and after both deltas, or that is written as 0.
  // A posterior that both row blocks write counts for both.
  function automatic bit lane_changed(int stored, int result);
    return ((result < 0) != (stored < 0)) || (result == 0);
  endfunction

  function automatic bit pair_writes(int p, int k, int c);
    int other;

    other = R - 1 - p;
    return (R > 1) && own_we[p][k][c] && own_we[other][k][c] &&
        (own_bank[p][k] == own_bank[other][k]);
  endfunction

  function automatic bit bank_shared(int p, int k);
    int other;
    bit mine;
    bit theirs;

    other  = R - 1 - p;
    mine   = 1'b0;
    theirs = 1'b0;
    for (int c = 0; c < COLS; c++) begin
      mine   = mine || own_we[p][k][c];
      theirs = theirs || own_we[other][k][c];
    end
    return (R > 1) && mine && theirs && (own_bank[p][k] == own_bank[other][k]);
  endfunction

  task automatic expect_flags();
    bit landing;
    bit any_read;
    bit any_changed;
    bit read          [R];
    bit changed       [R];
    bit flipped       [R];
    bit zeroed        [R];
    bit moved         [R];
    bit above         [R];
    bit pair_changed  [R];
    bit alone_changed [R];
    bit own_changed   [R];
    bit masked        [R];
    bit pinned        [R];
    int back;
    int joint;
    int crossed;
    bit counted       [NB] [COLS];

    landing     = 1'b0;
    any_read    = 1'b0;
    any_changed = 1'b0;
    back        = 0;
    joint       = 0;
    crossed     = 0;
    for (int b = 0; b < NB; b++) begin
      counted[b] = '{default: 1'b0};
    end
    for (int p = 0; p < R; p++) begin
      int size;

      size             = QUARTER * (own_quarter[p] + 1);
      read[p]          = req[p].valid && req[p].read_unsat;
      changed[p]       = 1'b0;
      flipped[p]       = 1'b0;
      zeroed[p]        = 1'b0;
      moved[p]         = 1'b0;
      above[p]         = 1'b0;
      pair_changed[p]  = 1'b0;
      alone_changed[p] = 1'b0;
      own_changed[p]   = 1'b0;
      masked[p]        = 1'b0;
      pinned[p]        = 1'b0;
      landing          = landing || req[p].valid;
      any_read         = any_read || read[p];
      if (!req[p].valid && req[p].read_unsat) begin
        hits_idle_read++;
      end
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          int bank;

          bank = own_bank[p][k];
          if (own_we[p][k][c]) begin
            for (int n = 0; n < M; n++) begin
              int stored;
              int result;

              stored = model[bank][c][n];
              result  = next[bank][c][n];
              if (n >= size) begin
                above[p] = above[p] || lane_changed(stored, result);
              end else if (lane_changed(stored, result)) begin
                changed[p] = 1'b1;
                flipped[p] = flipped[p] || ((result < 0) != (stored < 0));
                zeroed[p]  = zeroed[p] || (result == 0);
                if (pair_writes(p, k, c)) begin
                  pair_changed[p] = 1'b1;
                end else if (bank_shared(p, k)) begin
                  alone_changed[p] = 1'b1;
                end else begin
                  own_changed[p] = 1'b1;
                end
                if (!counted[bank][c] && ((result < 0) != (stored < 0))) begin
                  crossed++;
                end
              end else if (result != stored) begin
                moved[p] = 1'b1;
              end
            end
            counted[bank][c] = 1'b1;
          end else if (req[p].valid) begin
            // A column left unwritten that the delta would have changed
            if (req[p].edges[k][c].present) begin
              pinned[p] = 1'b1;
            end
            if (!req[p].edges[k][c].present && committed[bank]) begin
              for (int n = 0; n < size; n++) begin
                int stored;

                stored = model[bank][c][n];
                if (lane_changed(stored, saturate(stored + delta[p][k][c][n]))) begin
                  masked[p] = 1'b1;
                end
              end
            end
          end
        end
      end
      any_changed = any_changed || changed[p];
      flags_next[p].valid   = req[p].valid;
      flags_next[p].disturb = req[p].valid && (read[p] || changed[p]);
    end

    // Shared posteriors, result the first delta alone
    if (R > 1) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          if (pair_writes(0, k, c)) begin
            for (int n = 0; n < QUARTER * (own_quarter[0] + 1); n++) begin
              int lambda;
              int middle;
              bit first_cross;
              bit both_cross;

              lambda      = model[own_bank[0][k]][c][n];
              middle      = saturate(lambda + delta[0][k][c][n]);
              first_cross = (middle < 0) != (lambda < 0);
              both_cross  = (next[own_bank[0][k]][c][n] < 0) != (lambda < 0);
              if (first_cross && !both_cross) begin
                back++;
              end
              if (!first_cross && both_cross && ((lambda + delta[R-1][k][c][n] < 0) == (lambda < 0))) begin
                joint++;
              end
            end
          end
        end
      end
    end

    // Cases reached, by visit and by step
    if (!landing) begin
      hits_bubble++;
    end
    for (int p = 0; p < R; p++) begin
      int other;

      other = R - 1 - p;
      if (!req[p].valid) begin
        if (req[other].valid) begin
          hits_idle_visit++;
        end
        continue;
      end
      if (!read[p] && !changed[p]) begin
        hits_clean++;
        if (above[p]) begin
          hits_above_only++;
        end
        if (moved[p]) begin
          hits_magnitude++;
        end
        if (masked[p]) begin
          hits_absent_masked++;
        end
        if (pinned[p]) begin
          hits_pinned_clear++;
        end
      end
      if (read[p] && !changed[p]) begin
        hits_read_only++;
      end
      if (!read[p] && flipped[p]) begin
        hits_flip_written++;
      end
      if (!read[p] && zeroed[p] && !flipped[p]) begin
        hits_zero_written++;
      end
      if (R > 1 && req[other].valid && changed[p] && !read[other] && !changed[other]) begin
        hits_one_side[p]++;
      end
      if (R > 1 && p == 0 && pair_changed[0] && !read[0] && !read[1] &&
          ((!own_changed[0] && !alone_changed[0]) || (!own_changed[1] && !alone_changed[1]))) begin
        hits_shared_both++;
      end
      if (R > 1 && alone_changed[p] && !own_changed[p] && !pair_changed[p] && !read[other] &&
          !changed[other]) begin
        hits_alone_change++;
      end
    end

    // A posterior taken across zero and back leaves the step clean, and one
    // taken across by both deltas together is the only change of its step
    if (landing && !any_read && !any_changed && (back != 0)) begin
      hits_flip_back++;
    end
    if (landing && !any_read && (crossed == 1) && (joint == 1)) begin
      hits_joint_flip++;
    end
  endtask

  // Reference of the pair order, bank by bank, and the port writes it asks for
  task automatic expect_writes();
    for (int b = 0; b < NB; b++) begin
      for (int c = 0; c < COLS; c++) begin
        written[b][c] = 1'b0;
        for (int n = 0; n < M; n++) begin
          next[b][c][n] = model[b][c][n];
        end
      end
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        for (int c = 0; c < COLS; c++) begin
          if (own_we[p][k][c]) begin
            int bank;

            bank = own_bank[p][k];
            written[bank][c] = 1'b1;
            for (int n = 0; n < M; n++) begin
              int sum;

              sum = next[bank][c][n] + delta[p][k][c][n];
              next[bank][c][n] = saturate(sum);
              if (sum > LIMIT) begin
                hits_high++;
              end
              if (sum < -LIMIT) begin
                hits_low++;
              end
            end
          end
        end
      end
    end

    for (int k = 0; k < GROUPS; k++) begin
      bit writes [R];
      bit shared;

      for (int p = 0; p < R; p++) begin
        writes[p] = 1'b0;
        for (int c = 0; c < COLS; c++) begin
          writes[p] = writes[p] || own_we[p][k][c];
        end
      end
      shared = (R > 1) && writes[0] && writes[R-1] && (own_bank[0][k] == own_bank[R-1][k]);
      if (shared) begin
        hits_shared++;
      end else if (R > 1 && writes[0] && writes[R-1]) begin
        hits_unshared++;
      end
      if (R > 1 && !writes[0] && writes[R-1] && own_bank[0][k] == own_bank[R-1][k]) begin
        hits_alone++;
      end
      if (R > 1 && !req[0].valid && req[R-1].valid && own_bank[0][k] == own_bank[R-1][k]) begin
        hits_stale++;
      end
      if (R > 1 && req[0].valid && !req[R-1].valid && own_bank[0][k] == own_bank[R-1][k]) begin
        hits_stale++;
      end

      // A shared bank is written through port 0 and every other write through
      // its own port
      for (int p = 0; p < R; p++) begin
        for (int c = 0; c < COLS; c++) begin
          int bank;

          bank = own_bank[p][k];
          if (shared) begin
            port_we[p][k][c] = (p == 0) && written[bank][c];
          end else begin
            port_we[p][k][c] = own_we[p][k][c];
          end
          for (int n = 0; n < M; n++) begin
            port_data[p][k][c][n] = next[bank][c][n];
          end
        end
      end

      if (shared) begin
        for (int c = 0; c < COLS; c++) begin
          if (own_we[0][k][c] && own_we[R-1][k][c]) begin
            for (int n = 0; n < M; n++) begin
              int lambda;
              int joint;

              lambda = model[own_bank[0][k]][c][n];
              joint  = saturate(lambda + delta[0][k][c][n] + delta[R-1][k][c][n]);
              if (joint != next[own_bank[0][k]][c][n]) begin
                if (lambda + delta[0][k][c][n] > LIMIT) begin
                  hits_order_high++;
                end else if (lambda + delta[0][k][c][n] < -LIMIT) begin
                  hits_order_low++;
                end
              end
            end
          end
        end
      end
    end
    expect_flags();
  endtask

  task automatic drive_commit(bit allow);
    commit     = '0;
    commit_due = 1'b0;
    if (!allow || $urandom_range(3) != 0) begin
      return;
    end

    // A write-back and a commit never meet on one bank
    for (int attempt = 0; attempt < 4 && !commit_due; attempt++) begin
      int bank;

      bank = pick(0, NB - 1);
      if (!written[bank][0] && !written[bank][1]) begin
        commit_due  = 1'b1;
        commit_bank = bank;
      end
    end
    if (!commit_due) begin
      return;
    end

    commit.valid = 1'b1;
    commit.bank  = BANK_W'(commit_bank);
    commit.hot   = bank_hot(commit.bank);
    for (int c = 0; c < COLS; c++) begin
      int mode;

      mode = pick(0, 4);
      for (int n = 0; n < M; n++) begin
        commit_data[c][n] = post_value(mode);
      end
    end

    // Tail position of a frame of Z = Q M/4, information column held at +127
    // below Z, and both columns committed as 0 from Z up
    commit_tail = in_flight(commit_bank) ? tail[commit_bank] : ($urandom_range(5) == 0);
    if (commit_tail) begin
      int size;

      size = QUARTER * pick(1, QUARTERS);
      if (size < M) begin
        hits_tail_small++;
      end
      for (int n = 0; n < M; n++) begin
        commit_data[0][n] = (n < size) ? LIMIT : 0;
        if (n >= size) begin
          commit_data[1][n] = 0;
        end
      end
    end

    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        commit.post[c][n] = post_t'(commit_data[c][n]);
      end
    end
  endtask

  task automatic drive_reads();
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        issue_sel[p][k] = GSEL_W'(pick(0, GROUP_BANKS - 1));
      end
      issue_hot[p] = group_hot(issue_sel[p]);
    end
    exit_bank = BANK_W'(pick(0, NB - 1));
    exit_hot  = bank_hot(exit_bank);
  endtask

  // Write-back of the step due, then the issue, commit and reads of the cycle
  task automatic drive_cycle(bit allow_issue, bit force_issue, bit allow_commit);
    present_due();
    steer_deltas();
    expect_writes();
    draw_issue(allow_issue, force_issue);
    drive_commit(allow_commit);
    drive_reads();
  endtask

  // No step may be in flight, because this cycle neither lands nor issues one
  task automatic drive_idle();
    if (steps_pending()) begin
      $fatal(1, "idle cycle with steps in flight");
    end
    due_mode = STEER_NONE;
    for (int p = 0; p < R; p++) begin
      clear_request(p);
      issue[p]       = '0;
      issue[p].valid = 1'b0;
      for (int k = 0; k < GROUPS; k++) begin
        own_bank[p][k]  = k;
        issue[p].sel[k] = GSEL_W'(pick(0, GROUP_BANKS - 1));
        for (int c = 0; c < COLS; c++) begin
          own_we[p][k][c]      = 1'b0;
          issue[p].edges[k][c] = idle_edge();
        end
      end
    end
    expect_writes();
    commit_due = 1'b0;
    commit = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic bit column_equal(post_t [M-1:0] data, int bank, int c);
    for (int n = 0; n < M; n++) begin
      if (int'(data[n]) != model[bank][c][n]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_outputs();
    for (int p = 0; p < R; p++) begin
      score(flags[p] === flags_want[p], $sformatf(
            "flags of processor %0d are %b, expected %b", p, flags[p], flags_want[p]));
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        int issue_bank;
        int wb_bank;

        issue_bank = bank_of(k, int'(issue_sel[p][k]));
        wb_bank    = own_bank[p][k];
        score(wb_sel[p][k] == req[p].sel[k], $sformatf("wb_sel of port %0d group %0d", p, k));
        score(wb_hot[p][k] == req[p].hot[k], $sformatf("wb_hot of port %0d group %0d", p, k));

        for (int c = 0; c < COLS; c++) begin
          bit write_ok;
          bit enable_ok;

          if (committed[issue_bank]) begin
            score(column_equal(issue_data[p][k][c], issue_bank, c), $sformatf(
                  "issue read of port %0d bank %0d column %0d", p, issue_bank, c));
          end
          if (committed[wb_bank]) begin
            score(column_equal(wb_data[p][k][c], wb_bank, c), $sformatf(
                  "write-back read of port %0d bank %0d column %0d", p, wb_bank, c));
          end
          score(wb_we[p][k][c] == port_we[p][k][c], $sformatf(
                "wb_we of port %0d group %0d column %0d is %b", p, k, c, wb_we[p][k][c]));

          // Bank enables of every lane run, on the bank of the port alone
          enable_ok = 1'b1;
          for (int r = 0; r < COPIES; r++) begin
            for (int s = 0; s < GROUP_BANKS; s++) begin
              if (wb_enable[p][k][c][r][s] != (port_we[p][k][c] && bank_of(k, s) == wb_bank)) begin
                enable_ok = 1'b0;
              end
            end
          end
          score(enable_ok, $sformatf("bank enables of port %0d group %0d column %0d", p, k, c));
          if (port_we[p][k][c]) begin
            write_ok = 1'b1;
            for (int n = 0; n < M; n++) begin
              if (int'(wb_wdata[p][k][c][n]) != port_data[p][k][c][n]) begin
                write_ok = 1'b0;
              end
            end
            score(write_ok, $sformatf(
                  "write-back data of port %0d bank %0d column %0d", p, wb_bank, c));
          end
        end
      end
    end

    if (committed[int'(exit_bank)]) begin
      bit exit_ok;

      exit_ok = 1'b1;
      for (int c = 0; c < COLS; c++) begin
        exit_ok = exit_ok && column_equal(exit_data[c], int'(exit_bank), c);
      end
      score(exit_ok, $sformatf("exit read of bank %0d", exit_bank));
    end
  endtask

  // Every committed bank after the clock, so a write to a bank that no row
  // block selects, or a lost write of a pair, is found at once
  task automatic check_store();
    for (int b = 0; b < NB; b++) begin
      if (committed[b]) begin
        for (int c = 0; c < COLS; c++) begin
          score(column_equal(bank_now[b][c], b, c), $sformatf("bank %0d column %0d", b, c));
        end
      end
    end
  endtask

  task automatic update_model();
    slot       = (slot + 1) % LAG;
    flags_want = flags_next;
    for (int b = 0; b < NB; b++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          model[b][c][n] = next[b][c][n];
        end
      end
    end

    if (commit_due) begin
      committed[commit_bank] = 1'b1;
      tail[commit_bank]      = commit_tail;
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          model[commit_bank][c][n] = commit_data[c][n];
        end
      end
    end
  endtask

  // One clock: drive after the edge, check before the next, then advance
  task automatic finish_cycle();
    @(negedge clk);
    check_outputs();
    @(posedge clk);
    update_model();
    cycles++;
    #1;
    check_store();
  endtask

  task automatic run_cycle(bit allow_issue, bit allow_commit);
    drive_cycle(allow_issue, 1'b0, allow_commit);
    finish_cycle();
  endtask

  task automatic sweep_banks();
    for (int b = 0; b < NB; b++) begin
      drive_idle();
      exit_bank = BANK_W'(b);
      exit_hot  = bank_hot(exit_bank);
      for (int p = 0; p < R; p++) begin
        for (int k = 0; k < GROUPS; k++) begin
          issue_sel[p][k] = GSEL_W'(b / GROUPS);
        end
        issue_hot[p] = group_hot(issue_sel[p]);
      end
      finish_cycle();
    end
  endtask

  // Reset in mid-traffic. The sources are in reset too, so their valids drop
  // with rst_n and the steps in flight are lost, and the stores must keep
  // their contents.
  task automatic reset_pulse(int length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    flags_want = '0;
    flush_steps();
    drive_idle();
    repeat (length) begin
      drive_reads();
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      update_model();
      cycles++;
    end
    #1;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int total;

    passed          = 0;
    failed          = 0;
    cycles          = 0;
    hits_high       = 0;
    hits_low        = 0;
    hits_pinned     = 0;
    hits_absent     = 0;
    hits_same_bank  = 0;
    hits_idle       = 0;
    hits_tail_small = 0;
    hits_shared     = 0;
    hits_unshared   = 0;
    hits_stale      = 0;
    hits_idle_issue = 0;
    hits_alone      = 0;
    hits_order_high = 0;
    hits_order_low  = 0;
    hits_clean        = 0;
    hits_read_only    = 0;
    hits_above_only   = 0;
    hits_flip_written = 0;
    hits_zero_written = 0;
    hits_magnitude    = 0;
    hits_absent_masked = 0;
    hits_pinned_clear = 0;
    hits_bubble       = 0;
    hits_idle_visit   = 0;
    hits_shared_both  = 0;
    hits_alone_change = 0;
    hits_flip_back    = 0;
    hits_joint_flip   = 0;
    hits_idle_read    = 0;
    hits_one_side     = '{default: 0};
    flags_next        = '0;
    flags_want        = '0;
    due_mode          = STEER_NONE;
    commit_tail     = 1'b0;
    for (int b = 0; b < NB; b++) begin
      committed[b] = 1'b0;
      tail[b]      = 1'b0;
    end
    for (int s = 0; s < LAG; s++) begin
      step_mode[s] = STEER_NONE;
      for (int p = 0; p < R; p++) begin
        step_quarter[s][p] = 0;
        step_read[s][p]    = 1'b0;
      end
    end
    for (int p = 0; p < R; p++) begin
      for (int k = 0; k < GROUPS; k++) begin
        previous_bank[p][k] = k;
        last_bank[p][k]     = k;
      end
    end
    slot = 0;
    flush_steps();

    if (!$value$plusargs("cycles=%d", total)) begin
      total = (M > 32) ? 300 : 1500;
    end
    $display("delta write-back testbench, M = %0d, R = %0d, %0d cycles", M, R, total);

    rst_n = 1'b0;
    drive_idle();
    drive_reads();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Fill every bank, first cycle after reset included
    for (int b = 0; b < NB; b++) begin
      drive_idle();
      drive_reads();
      commit_due   = 1'b1;
      commit_tail  = 1'b0;
      commit_bank  = b;
      commit.valid = 1'b1;
      commit.bank  = BANK_W'(b);
      commit.hot   = bank_hot(commit.bank);
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          commit_data[c][n] = post_value(pick(0, 4));
          commit.post[c][n] = post_t'(commit_data[c][n]);
        end
      end
      finish_cycle();
    end
    sweep_banks();

    // Random traffic, write-backs every cycle, resets in the middle
    for (int i = 0; i < total; i++) begin
      if (i == total / 3 || i == (2 * total) / 3) begin
        reset_pulse(2 + i % 3);

        // Issue and commit in the first cycle after the release
        drive_cycle(1'b1, 1'b1, 1'b1);
        finish_cycle();
      end
      run_cycle(1'b1, 1'b1);
    end

    // Land the steps in flight, then read every bank
    repeat (LAG) begin
      run_cycle(1'b0, 1'b1);
    end
    sweep_banks();

    $display(
        "coverage: %0d saturated high, %0d saturated low, %0d pinned, %0d absent, %0d same bank, %0d idle, %0d tails below Z = M",
        hits_high, hits_low, hits_pinned, hits_absent, hits_same_bank, hits_idle, hits_tail_small);
    if (hits_high == 0 || hits_low == 0 || hits_pinned == 0 || hits_absent == 0 ||
        hits_tail_small == 0) begin
      failed++;
      $error("a required case was never reached");
    end
    if (R > 1) begin
      $display(
          "pairs: %0d shared, %0d unshared, %0d stale selects, %0d stale issue selects, %0d written by processor 1 alone, %0d lanes ordered past +127, %0d past -127",
          hits_shared, hits_unshared, hits_stale, hits_idle_issue, hits_alone, hits_order_high,
          hits_order_low);
      if (hits_shared == 0 || hits_unshared == 0 || hits_stale == 0 || hits_idle_issue == 0 ||
          hits_alone == 0 || hits_order_high == 0 || hits_order_low == 0) begin
        failed++;
        $error("a required pair case was never reached");
      end
    end

    $display(
        "flags: %0d clean visits, %0d set by a read flag alone, %0d clean with changes at and above Z only, %0d set by a written sign, %0d set by a 0 written alone, %0d clean with magnitudes changed, %0d clean beside an absent column that would change, %0d clean with a pinned column",
        hits_clean, hits_read_only, hits_above_only, hits_flip_written, hits_zero_written,
        hits_magnitude, hits_absent_masked, hits_pinned_clear);
    $display(
        "bubbles: %0d steps without a visit, %0d idle processors beside a visit, %0d idle read flags",
        hits_bubble, hits_idle_visit, hits_idle_read);
    if (hits_clean == 0 || hits_read_only == 0 || hits_above_only == 0 ||
        hits_flip_written == 0 || hits_zero_written == 0 || hits_magnitude == 0 ||
        hits_absent_masked == 0 || hits_pinned_clear == 0 || hits_bubble == 0 ||
        (R > 1 && (hits_idle_visit == 0 || hits_idle_read == 0))) begin
      failed++;
      $error("a required flag case was never reached");
    end
    if (R > 1) begin
      $display(
          "flag pairs: %0d set on processor 0 alone, %0d on processor 1 alone, %0d shared posteriors setting both, %0d set by a column of a shared bank that one row block writes, %0d clean steps across zero and back, %0d steps across by both deltas only",
          hits_one_side[0], hits_one_side[R-1], hits_shared_both, hits_alone_change,
          hits_flip_back, hits_joint_flip);
      if (hits_one_side[0] == 0 || hits_one_side[R-1] == 0 || hits_shared_both == 0 ||
          hits_alone_change == 0 || hits_flip_back == 0 || hits_joint_flip == 0) begin
        failed++;
        $error("a required flag pair case was never reached");
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "delta write-back testbench failed");
    end
    $finish;
  end

endmodule
