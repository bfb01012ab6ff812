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
      .wb_wdata (wb_wdata)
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
  int slot;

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
    req[p].valid = 1'b0;
    req[p].sel   = '0;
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

    for (int p = 0; p < R; p++) begin
      step_valid[slot][p] = valid[p];
      issue[p].valid      = valid[p];
      issue[p].first      = 1'($urandom_range(1));
      issue[p].entry      = ENTRY_W'($urandom);
      issue[p].quarter    = quarter_t'($urandom);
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
    for (int p = 0; p < R; p++) begin
      clear_request(p);
      req[p].valid = step_valid[slot][p];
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
    slot = (slot + 1) % LAG;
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
    commit_tail     = 1'b0;
    for (int b = 0; b < NB; b++) begin
      committed[b] = 1'b0;
      tail[b]      = 1'b0;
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "delta write-back testbench failed");
    end
    $finish;
  end

endmodule
