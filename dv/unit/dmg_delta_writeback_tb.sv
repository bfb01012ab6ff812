// =============================================================================
// dmg_delta_writeback_tb.sv : write-back and LLR store unit testbench
// =============================================================================

module dmg_delta_writeback_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int LIMIT = 127;
  localparam int DELTA_LIMIT = 62;
  localparam int REPORT_MAX = 20;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;
  commit_t                                  commit;
  group_sel_t                               issue_sel;
  group_hot_t                               issue_hot;
  post_t      [GROUPS-1:0][COLS-1:0][M-1:0] issue_data;
  group_sel_t                               wb_sel;
  group_hot_t                               wb_hot;
  post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_data;
  logic       [GROUPS-1:0][COLS-1:0]        wb_we;
  post_t      [GROUPS-1:0][COLS-1:0][M-1:0] wb_wdata;
  logic       [BANK_W-1:0]                  exit_bank;
  bank_hot_t                                exit_hot;
  position_t                                exit_data;
  wb_req_t                                  req;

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
      .wb_we     (wb_we),
      .wb_wdata  (wb_wdata),
      .exit_bank (exit_bank),
      .exit_hot  (exit_hot),
      .exit_data (exit_data)
  );

  dmg_delta_writeback u_writeback (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .wb_sel  (wb_sel),
      .wb_hot  (wb_hot),
      .wb_data (wb_data),
      .wb_we   (wb_we),
      .wb_wdata(wb_wdata)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Bank b holds position columns model[b][c][n]. A tail bank keeps its
  // information column at +127 and every edge into it is pinned.
  int model           [    NB] [COLS] [M];
  bit committed       [    NB];
  bit tail            [    NB];

  // Writes of the cycle being driven
  bit expect_we       [GROUPS] [COLS];
  int expect_data     [GROUPS] [COLS] [M];
  int expect_bank     [GROUPS];
  bit commit_due;
  bit commit_tail;
  int commit_bank;
  int commit_data     [  COLS] [   M];

  int previous_sel    [GROUPS];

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
  task automatic clear_request();
    req.valid = 1'b0;
    req.sel   = '0;
    req.hot   = group_hot('0);
    req.edges = '0;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        req.delta[k][c] = '0;
      end
    end
  endtask

  task automatic drive_writeback(bit allow, bit force_valid);
    clear_request();
    req.valid = force_valid || (allow && ($urandom_range(7) != 0));
    if (!req.valid) begin
      hits_idle++;
    end

    for (int k = 0; k < GROUPS; k++) begin
      int sel;
      int bank;

      sel = ($urandom_range(1) != 0) ? previous_sel[k] : pick(0, GROUP_BANKS - 1);
      if (sel == previous_sel[k]) begin
        hits_same_bank++;
      end
      previous_sel[k] = sel;
      bank            = sel * GROUPS + k;
      expect_bank[k]  = bank;
      req.sel[k]      = GSEL_W'(sel);
      req.hot         = group_hot(req.sel);

      for (int c = 0; c < COLS; c++) begin
        int mode;
        bit present;
        bit pinned;

        present                 = committed[bank] && ($urandom_range(3) != 0);
        pinned                  = (c == 0 && tail[bank]) || (!present && ($urandom_range(3) == 0));
        req.edges[k][c].present = present;
        req.edges[k][c].pinned  = pinned;
        req.edges[k][c].shift   = shift_t'($urandom);
        expect_we[k][c]         = req.valid && present && !pinned;
        if (req.valid && !present) begin
          hits_absent++;
        end
        if (req.valid && present && pinned) begin
          hits_pinned++;
        end

        mode = pick(0, 4);
        for (int n = 0; n < M; n++) begin
          int delta;
          int sum;

          delta = delta_value(mode);
          req.delta[k][c][n] = delta_t'(delta);
          if (committed[bank]) begin
            sum = model[bank][c][n] + delta;
            expect_data[k][c][n] = saturate(sum);
            if (expect_we[k][c] && sum > LIMIT) begin
              hits_high++;
            end
            if (expect_we[k][c] && sum < -LIMIT) begin
              hits_low++;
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
      bit busy;

      bank = pick(0, NB - 1);
      busy = 1'b0;
      for (int c = 0; c < COLS; c++) begin
        if (expect_we[bank%GROUPS][c] && expect_bank[bank%GROUPS] == bank) begin
          busy = 1'b1;
        end
      end
      if (!busy) begin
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
    commit_tail = ($urandom_range(5) == 0);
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
    for (int k = 0; k < GROUPS; k++) begin
      issue_sel[k] = GSEL_W'(pick(0, GROUP_BANKS - 1));
    end
    issue_hot = group_hot(issue_sel);
    exit_bank = BANK_W'(pick(0, NB - 1));
    exit_hot  = bank_hot(exit_bank);
  endtask

  task automatic drive_cycle(bit allow_writeback, bit allow_commit);
    drive_writeback(allow_writeback, 1'b0);
    drive_commit(allow_commit);
    drive_reads();
  endtask

  task automatic drive_idle();
    for (int k = 0; k < GROUPS; k++) begin
      expect_bank[k] = k;
      for (int c = 0; c < COLS; c++) begin
        expect_we[k][c] = 1'b0;
      end
    end
    commit_due = 1'b0;
    clear_request();
    commit = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    for (int k = 0; k < GROUPS; k++) begin
      int issue_bank;
      int wb_bank;

      issue_bank = int'(issue_sel[k]) * GROUPS + k;
      wb_bank    = expect_bank[k];
      score(wb_sel[k] == req.sel[k], $sformatf("wb_sel of group %0d", k));

      for (int c = 0; c < COLS; c++) begin
        bit issue_ok;
        bit read_ok;
        bit write_ok;

        issue_ok = 1'b1;
        read_ok  = 1'b1;
        write_ok = 1'b1;
        for (int n = 0; n < M; n++) begin
          if (committed[issue_bank] && int'(issue_data[k][c][n]) != model[issue_bank][c][n]) begin
            issue_ok = 1'b0;
          end
          if (committed[wb_bank] && int'(wb_data[k][c][n]) != model[wb_bank][c][n]) begin
            read_ok = 1'b0;
          end
          if (expect_we[k][c] && int'(wb_wdata[k][c][n]) != expect_data[k][c][n]) begin
            write_ok = 1'b0;
          end
        end
        if (committed[issue_bank]) begin
          score(issue_ok, $sformatf("issue read of bank %0d column %0d", issue_bank, c));
        end
        if (committed[wb_bank]) begin
          score(read_ok, $sformatf("write-back read of bank %0d column %0d", wb_bank, c));
        end
        score(wb_we[k][c] == expect_we[k][c], $sformatf(
              "wb_we of group %0d column %0d is %b", k, c, wb_we[k][c]));
        if (expect_we[k][c]) begin
          score(write_ok, $sformatf("write-back data of bank %0d column %0d", wb_bank, c));
        end
      end
    end

    if (committed[int'(exit_bank)]) begin
      bit exit_ok;

      exit_ok = 1'b1;
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          if (int'(exit_data[c][n]) != model[int'(exit_bank)][c][n]) begin
            exit_ok = 1'b0;
          end
        end
      end
      score(exit_ok, $sformatf("exit read of bank %0d", exit_bank));
    end
  endtask

  task automatic update_model();
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        if (expect_we[k][c]) begin
          for (int n = 0; n < M; n++) begin
            model[expect_bank[k]][c][n] = expect_data[k][c][n];
          end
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
  task automatic run_cycle(bit allow_writeback, bit allow_commit);
    drive_cycle(allow_writeback, allow_commit);
    @(negedge clk);
    check_outputs();
    @(posedge clk);
    update_model();
    cycles++;
    #1;
  endtask

  task automatic sweep_banks();
    for (int b = 0; b < NB; b++) begin
      drive_idle();
      exit_bank = BANK_W'(b);
      exit_hot  = bank_hot(exit_bank);
      for (int k = 0; k < GROUPS; k++) begin
        issue_sel[k] = GSEL_W'(b / GROUPS);
      end
      issue_hot = group_hot(issue_sel);
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      update_model();
      cycles++;
      #1;
    end
  endtask

  // Reset in mid-traffic. The sources are in reset too, so their valids drop
  // with rst_n, and the stores must keep their contents.
  task automatic reset_pulse(int length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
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
    commit_tail     = 1'b0;
    for (int b = 0; b < NB; b++) begin
      committed[b] = 1'b0;
      tail[b]      = 1'b0;
    end
    for (int k = 0; k < GROUPS; k++) begin
      previous_sel[k] = 0;
    end

    if (!$value$plusargs("cycles=%d", total)) begin
      total = (M > 32) ? 300 : 1500;
    end
    $display("delta write-back testbench, M = %0d, %0d cycles", M, total);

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
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      update_model();
      cycles++;
      #1;
    end
    sweep_banks();

    // Random traffic, write-backs every cycle, resets in the middle
    for (int i = 0; i < total; i++) begin
      if (i == total / 3 || i == (2 * total) / 3) begin
        reset_pulse(2 + i % 3);

        // Write-back and commit in the first cycle after the release
        drive_writeback(1'b1, 1'b1);
        drive_commit(1'b1);
        drive_reads();
        @(negedge clk);
        check_outputs();
        @(posedge clk);
        update_model();
        cycles++;
        #1;
      end
      run_cycle(1'b1, 1'b1);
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "delta write-back testbench failed");
    end
    $finish;
  end

endmodule
