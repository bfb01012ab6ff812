// =============================================================================
// dmg_exit_tb.sv : exit unit testbench with a reference model
// =============================================================================

module dmg_exit_tb
  import dmg_pkg::*;
#(
  parameter bit VARIANT_A = 1'b0,
  parameter int SEED      = 1,
  parameter int PERIOD    = 16,
  parameter int WINDOW    = 6
);

  localparam int unsigned DATA_W = VARIANT_A ? HD_W : SOFT_W;

  typedef logic [COLS-1:0][M-1:0] hard_t;

  logic         clk;
  logic         rst_n;
  grid_t        grid;
  logic [P_W-1:0] period;
  exit_req_t    req;
  logic [BANK_W-1:0] exit_bank;
  position_t    exit_data;
  commit_t      commit;
  exit_req_t    query;
  query_edges_t query_edges;
  logic         m_tvalid;
  logic [DATA_W-1:0] m_tdata;
  logic [OUT_USER_W-1:0] m_tuser;
  logic         m_tlast;
  exit_stats_t  stats;

  dmg_exit #(
    .VARIANT_A (VARIANT_A)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .grid        (grid),
    .period      (period),
    .req         (req),
    .exit_bank   (exit_bank),
    .exit_data   (exit_data),
    .commit      (commit),
    .query       (query),
    .query_edges (query_edges),
    .m_tvalid    (m_tvalid),
    .m_tdata     (m_tdata),
    .m_tuser     (m_tuser),
    .m_tlast     (m_tlast),
    .stats       (stats)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  int P;
  int W;
  int slot;
  int cycle;
  int errors;
  int beats_seen;
  int positions_seen;
  int unsat_positions;
  int zero_positions;

  // Per frame: period T, protograph J and table
  localparam int FRAMES = 8;

  int     frames;
  int     frame_t     [FRAMES];
  int     frame_j     [FRAMES];
  shift_t frame_table [FRAMES][T_MAX][DL][COLS];
  int     query_g;

  // Per grid slot holding a position
  int        pos_of   [int];
  int        len_of   [int];
  int        frame_of [int];
  bit        ctx_of   [int];
  bit        cad_of   [int];
  position_t chan_of  [int];
  position_t post_of  [int];

  position_t store [NB];

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic bit tail_of(input int g);
    return pos_of[g] >= len_of[g] - frame_j[frame_of[g]] + 1;
  endfunction

  function automatic hard_t hard_of(input position_t value);
    hard_t result;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        result[c][n] = value[c][n][POST_W-1];
      end
    end
    return result;
  endfunction

  function automatic int unsat_of(input int g);
    int    count;
    int    t;
    int    f;
    hard_t hd [DL];

    t = pos_of[g];
    f = frame_of[g];
    for (int j = 0; j < frame_j[f]; j++) begin
      if (t - j >= 0) begin
        hd[j] = hard_of(post_of[g-j]);
      end
    end
    count = 0;
    for (int r = 0; r < M; r++) begin
      bit x;
      x = 1'b0;
      for (int j = 0; j < frame_j[f]; j++) begin
        if (t - j >= 0) begin
          for (int c = 0; c < COLS; c++) begin
            int s;
            s = frame_table[f][(t-j)%frame_t[f]][j][c];
            x ^= hd[j][c][(r+s)%M];
          end
        end
      end
      count += x;
    end
    return count;
  endfunction

  function automatic int corrected_of(input int g);
    hard_t a;
    hard_t b;
    int    count;
    a     = hard_of(post_of[g]);
    b     = hard_of(chan_of[g]);
    count = 0;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < M; n++) begin
        if (!(c == 0 && tail_of(g))) begin
          count += (a[c][n] != b[c][n]);
        end
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus generation
  // ---------------------------------------------------------------------------
  function automatic post_t random_post(input int mode);
    int v;
    case (mode)
      0: v = int'($urandom_range(254)) - 127;
      1: v = ($urandom_range(63) == 0) ? -int'($urandom_range(127, 1)) : int'($urandom_range(127));
      default: v = int'($urandom_range(127, 1));
    endcase
    return post_t'(v);
  endfunction

  task automatic add_frame(input int start, input int len, input bit ctx, input int j,
                           input int mode);
    int f;

    f          = frames++;
    frame_t[f] = $urandom_range(T_MAX, 1);
    frame_j[f] = j;
    $display("dmg_exit_tb: frame %0d at slot %0d, L %0d T %0d J %0d context %0d", f, start, len,
             frame_t[f], j, ctx);
    for (int e = 0; e < T_MAX; e++) begin
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          frame_table[f][e][j][c] = shift_t'($urandom_range(M - 1));
        end
      end
    end
    for (int p = 0; p < len; p++) begin
      int g;
      g         = start + p;
      pos_of[g] = p;
      len_of[g] = len;
      frame_of[g] = f;
      ctx_of[g] = ctx;
      cad_of[g] = ($urandom_range(7) == 0);
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          if (c == 0 && p >= len - j + 1) begin
            chan_of[g][c][n] = post_t'(POST_MAX);
            post_of[g][c][n] = post_t'(POST_MAX);
          end else begin
            chan_of[g][c][n] = post_t'(int'($urandom_range(62)) - 31);
            post_of[g][c][n] = random_post(mode);
          end
        end
      end
    end
  endtask

  function automatic void drop_all();
    pos_of.delete();
    len_of.delete();
    frame_of.delete();
    ctx_of.delete();
    cad_of.delete();
    chan_of.delete();
    post_of.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Grid, sequencer, store and code table models
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int ns;
    int nc;
    ns = slot;
    nc = cycle + 1;
    if (nc == P) begin
      nc = 0;
      ns = slot + 1;
    end
    slot  <= ns;
    cycle <= nc;

    // Commit at cycle 1 of the next slot, final posteriors from the slot after
    if (nc == 1 && pos_of.exists(ns - 1)) begin
      store[(ns-1)%NB] <= chan_of[ns-1];
    end
    if (nc == 0 && pos_of.exists(ns - 2)) begin
      store[(ns-2)%NB] <= post_of[ns-2];
    end
  end

  always_comb begin
    grid       = '0;
    grid.cycle = CYCLE_W'(cycle);
    grid.first = (cycle == 0);
    grid.last  = (cycle == P - 1);
    period     = P_W'(P);

    commit = '0;
    if (cycle == 1 && pos_of.exists(slot - 1)) begin
      commit.valid = 1'b1;
      commit.bank  = BANK_W'((slot - 1) % NB);
      commit.post  = chan_of[slot-1];
    end

    req = '0;
    if (cycle == CAPTURE_X && pos_of.exists(slot - 1 - W)) begin
      int g;
      g           = slot - 1 - W;
      req.valid   = 1'b1;
      req.ctx     = ctx_of[g];
      req.pos     = POS_W'(pos_of[g]);
      req.phase   = PHASE_W'(pos_of[g] % frame_t[frame_of[g]]);
      req.first   = (pos_of[g] == 0);
      req.last    = (pos_of[g] == len_of[g] - 1);
      req.tail    = tail_of(g);
      req.cadence = cad_of[g];
      req.bank    = BANK_W'(g % NB);
    end
  end

  assign exit_data = store[exit_bank];

  // The query names the position of the latest capture
  always @(posedge clk) begin
    if (req.valid) begin
      query_g <= slot - 1 - W;
    end
    if (rst_n && query.valid && !(frame_of.exists(query_g) && (int'(query.pos) == pos_of[query_g])))
    begin
      errors++;
      $error("query of position %0d, expected the latest capture", query.pos);
    end
  end

  always_comb begin
    query_edges = '0;
    if (frame_of.exists(query_g)) begin
      int f;

      f = frame_of[query_g];
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          if (int'(query.pos) >= j && j < frame_j[f]) begin
            int e;
            e = (int'(query.pos) - j) % frame_t[f];
            query_edges[j][c].present = 1'b1;
            query_edges[j][c].shift   = frame_table[f][e][j][c];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int  ps;
    int  pc;
    int  g;
    bit  expect_valid;
    bit  first;
    bit  end_beat;
    bit  tail;
    logic [DATA_W-1:0] expect_data;
    logic [OUT_USER_W-1:0] expect_user;
    int  unsat;

    if (!rst_n) begin
      if (m_tvalid !== 1'b0 || stats.valid !== 1'b0) begin
        errors++;
        $error("output valid during reset");
      end
    end else begin
      // Port time of this clock is one cycle after the grid
      ps = slot;
      pc = cycle + 1;
      if (pc == P) begin
        pc = 0;
        ps = slot + 1;
      end
      g            = ps - W - 2;
      expect_valid = 1'b0;
      if (pos_of.exists(g) && pc < BEATS) begin
        tail = tail_of(g);
        if (VARIANT_A) begin
          expect_valid = tail ? (pc >= TAIL_BEAT && pc < TAIL_BEAT + HD_BEATS) : (pc < HD_BEATS);
          end_beat     = (pc == (tail ? TAIL_BEAT + HD_BEATS - 1 : HD_BEATS - 1));
        end else begin
          expect_valid = !tail || (pc >= TAIL_BEAT);
          end_beat     = (pc == BEATS - 1);
        end
        first = (pc == (tail ? TAIL_BEAT : 0));
      end

      if (m_tvalid !== expect_valid) begin
        errors++;
        $error("slot %0d cycle %0d: TVALID %b, expected %b", ps, pc, m_tvalid, expect_valid);
      end else if (expect_valid) begin
        hard_t hd;
        logic [BEATS*SOFT_W-1:0] flat;

        beats_seen++;
        hd   = hard_of(post_of[g]);
        flat = post_of[g];
        if (VARIANT_A) begin
          expect_data = tail ? '0 : hd[0][(pc % HD_BEATS)*HD_W+:HD_W];
        end else begin
          expect_data = flat[pc*SOFT_W+:SOFT_W];
        end
        unsat                    = unsat_of(g);
        expect_user              = '0;
        expect_user[OUT_SOF]     = first && (pos_of[g] == 0);
        expect_user[OUT_TAIL]    = tail;
        expect_user[OUT_UNSAT]   = (unsat != 0);
        expect_user[OUT_CADENCE] = cad_of[g];
        if (m_tdata !== expect_data) begin
          errors++;
          $error("position %0d beat %0d: data %h, expected %h", pos_of[g], pc, m_tdata, expect_data);
        end
        if (m_tuser !== expect_user) begin
          errors++;
          $error("position %0d beat %0d: TUSER %b, expected %b", pos_of[g], pc, m_tuser, expect_user);
        end
        if (m_tlast !== (end_beat && pos_of[g] == len_of[g] - 1)) begin
          errors++;
          $error("position %0d beat %0d: TLAST %b", pos_of[g], pc, m_tlast);
        end
        if (stats.valid !== first) begin
          errors++;
          $error("position %0d beat %0d: stats valid %b", pos_of[g], pc, stats.valid);
        end
        if (first) begin
          positions_seen++;
          unsat_positions += (unsat != 0);
          zero_positions  += (unsat == 0);
          if (stats.unsat !== UNSAT_W'(unsat) || stats.unsat_flag !== (unsat != 0) ||
              stats.corrected !== CORR_W'(corrected_of(g))) begin
            errors++;
            $error("position %0d: counts %0d/%0d, expected %0d/%0d", pos_of[g], stats.unsat,
                   stats.corrected, unsat, corrected_of(g));
          end
        end
      end
      if (!expect_valid && stats.valid !== 1'b0) begin
        errors++;
        $error("stats valid without a first beat");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int start;
    int len;
    int j_first;
    void'($urandom(SEED));
    errors          = 0;
    frames          = 0;
    query_g         = -1;
    beats_seen      = 0;
    positions_seen  = 0;
    unsat_positions = 0;
    zero_positions  = 0;
    P               = PERIOD;
    W               = WINDOW;
    $display("dmg_exit_tb: M %0d variant %s P %0d W %0d seed %0d", M, VARIANT_A ? "A" : "B", P, W,
             SEED);
    slot  = 0;
    cycle = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Two frames back to back, one of each protograph, then a gap, then one
    // frame cut by reset
    j_first = $urandom_range(J_MAX, J_MIN);
    start   = slot + 2;
    len     = $urandom_range(24, 16);
    add_frame(start, len, 1'b0, j_first, 1);
    start += len;
    len = 16;
    add_frame(start, len, 1'b1, J_MIN + J_MAX - j_first, 2);
    start += len + W + 4;
    len = $urandom_range(20, 16);
    add_frame(start, len, 1'b0, $urandom_range(J_MAX, J_MIN), 0);

    wait (slot == start + W + 6 && cycle == 4);
    @(negedge clk);
    rst_n = 1'b0;
    drop_all();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // First frame after reset
    start = slot + 1;
    len   = 16;
    add_frame(start, len, 1'b1, $urandom_range(J_MAX, J_MIN), 1);
    wait (slot == start + len + W + 4);
    @(negedge clk);

    $display("dmg_exit_tb: %0d positions, %0d beats, %0d with UNSAT, %0d clean", positions_seen,
             beats_seen, unsat_positions, zero_positions);
    if (unsat_positions == 0 || zero_positions == 0) begin
      errors++;
      $error("run did not reach both flagged and clean positions");
    end
    $display("dmg_exit_tb M=%0d: %0d passed, %0d failed", M, beats_seen + positions_seen, errors);
    $finish;
  end

endmodule
