// =============================================================================
// dmg_exit_tb.sv : exit unit testbench with a reference model
// =============================================================================

module dmg_exit_tb
  import dmg_pkg::*;
#(
    parameter int SEED = 1
);

  typedef logic [COLS-1:0][M-1:0] hard_t;

  // ---------------------------------------------------------------------------
  // Devices, variant B and variant A on the same stimulus
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  grid_t                         grid;
  logic         [       P_W-1:0] period;
  exit_req_t                     req;
  position_t                     exit_data;
  commit_t                       commit;
  query_edges_t                  query_edges;

  logic         [    BANK_W-1:0] soft_bank;
  exit_req_t                     soft_query;
  logic                          soft_tvalid;
  logic         [    SOFT_W-1:0] soft_tdata;
  logic         [OUT_USER_W-1:0] soft_tuser;
  logic                          soft_tlast;
  exit_stats_t                   soft_stats;

  logic         [    BANK_W-1:0] hard_bank;
  exit_req_t                     hard_query;
  logic                          hard_tvalid;
  logic         [      HD_W-1:0] hard_tdata;
  logic         [OUT_USER_W-1:0] hard_tuser;
  logic                          hard_tlast;
  exit_stats_t                   hard_stats;

  dmg_exit #(
      .VARIANT_A(1'b0)
  ) u_soft (
      .clk        (clk),
      .rst_n      (rst_n),
      .grid       (grid),
      .period     (period),
      .req        (req),
      .exit_bank  (soft_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (soft_query),
      .query_edges(query_edges),
      .m_tvalid   (soft_tvalid),
      .m_tdata    (soft_tdata),
      .m_tuser    (soft_tuser),
      .m_tlast    (soft_tlast),
      .stats      (soft_stats)
  );

  dmg_exit #(
      .VARIANT_A(1'b1)
  ) u_hard (
      .clk        (clk),
      .rst_n      (rst_n),
      .grid       (grid),
      .period     (period),
      .req        (req),
      .exit_bank  (hard_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (hard_query),
      .query_edges(query_edges),
      .m_tvalid   (hard_tvalid),
      .m_tdata    (hard_tdata),
      .m_tuser    (hard_tuser),
      .m_tlast    (hard_tlast),
      .stats      (hard_stats)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  localparam int FRAMES = 64;
  localparam int COUNT_LAG = 10;  // least P + first beat at which the counts are ready

  // Masks of a frame, members 0 to 4 of the nested family or these
  localparam int MASKS_RANDOM = -1;  // drawn to fit P
  localparam int MASKS_ONE = 5;  // one parity beat sent in every phase

  // Members 0 to 4 at Z = M, as listed in section 13.5
  localparam punct_t FAMILY_PM[5][PHASES] = '{
      '{8'h00, 8'h00, 8'h00, 8'h00},
      '{8'h02, 8'h01, 8'h02, 8'h01},
      '{8'h0A, 8'h05, 8'h0A, 8'h05},
      '{8'h2A, 8'h15, 8'h2A, 8'h15},
      '{8'hAA, 8'h55, 8'hAA, 8'h55}
  };

  int        P;
  int        W;
  int        slot;
  int        cycle;
  int        errors;
  int        late_errors;
  int        checks;
  int        beats_seen      [     2];
  int        positions_seen  [     2];
  int        unsat_positions;
  int        zero_positions;
  int        tails_seen      [     4];
  int        punct_seen      [PHASES];
  int        punct_tails;
  int        punct_ends      [PHASES];
  int        short_slots;
  int        p_min;

  // Per frame: period T, protograph J, Z and table
  int        frames;
  int        frame_t         [FRAMES];
  int        frame_j         [FRAMES];
  int        frame_z         [FRAMES];
  int        frame_p         [FRAMES];
  punct_t    frame_pm        [FRAMES] [PHASES];
  shift_t    frame_table     [FRAMES] [ T_MAX] [DL][COLS];

  // Per grid slot holding a position
  int        pos_of          [int];
  int        len_of          [int];
  int        frame_of        [int];
  ctx_id_t   ctx_of          [int];
  bit        cad_of          [int];
  position_t chan_of         [int];
  position_t post_of         [int];
  int        unsat_ref       [int];
  int        corr_ref        [int];

  position_t store           [    NB];

  // ---------------------------------------------------------------------------
  // Reference model, from the specification
  // ---------------------------------------------------------------------------
  function automatic int z_of(input int g);
    return frame_z[frame_of[g]];
  endfunction

  function automatic int q_of(input int g);
    return 4 * z_of(g) / M;
  endfunction

  function automatic bit tail_of(input int g);
    return pos_of[g] >= len_of[g] - frame_j[frame_of[g]] + 1;
  endfunction

  // Section 13.2: parity beats below 2Q whose mask bit is clear
  function automatic bit sent_beat(input int g, input int n);
    return n < 2 * q_of(g) && !frame_pm[frame_of[g]][pos_of[g]%PHASES][n];
  endfunction

  function automatic int sent_total(input int g);
    int count;
    count = 0;
    for (int n = 0; n < 2 * q_of(g); n++) begin
      count += sent_beat(g, n);
    end
    return count;
  endfunction

  // Parity beat carried at cycle 2Q + i
  function automatic int parity_at(input int g, input int i);
    int seen;
    seen = 0;
    for (int n = 0; n < 2 * q_of(g); n++) begin
      if (sent_beat(g, n)) begin
        if (seen == i) begin
          return n;
        end
        seen++;
      end
    end
    return -1;
  endfunction

  // Hard decision of bit n of column c, pinned bits decide to 0
  function automatic bit hard_bit(input int g, input int c, input int n);
    if (c == 0 && tail_of(g)) begin
      return 1'b0;
    end
    return post_of[g][c][n][POST_W-1];
  endfunction

  // Section 7.2: checks r < Z of row block t over its present edges
  function automatic int unsat_count(input int g);
    int t;
    int f;
    int z;
    int count;

    t     = pos_of[g];
    f     = frame_of[g];
    z     = frame_z[f];
    count = 0;
    for (int r = 0; r < z; r++) begin
      bit x;
      x = 1'b0;
      for (int j = 0; j < frame_j[f]; j++) begin
        if (t - j >= 0) begin
          for (int c = 0; c < COLS; c++) begin
            int s;
            s = frame_table[f][(t-j)%frame_t[f]][j][c];
            x ^= hard_bit(g - j, c, (r + s) % z);
          end
        end
      end
      count += x;
    end
    return count;
  endfunction

  // Section 7.3: bits below Z of each column, pinned and punctured bits
  // excluded
  function automatic int corrected_count(input int g);
    int count;
    count = 0;
    for (int c = 0; c < COLS; c++) begin
      for (int n = 0; n < z_of(g); n++) begin
        if (!(c == 0 && tail_of(g)) && !(c == 1 && !sent_beat(g, n / LANES))) begin
          count += (hard_bit(g, c, n) != chan_of[g][c][n][POST_W-1]);
        end
      end
    end
    return count;
  endfunction

  // Sections 4 and 7.4: soft beat n carries bits n LANES to n LANES + LANES - 1
  // of the position, information bits below Z and parity bits from Z
  function automatic logic [SOFT_W-1:0] soft_beat(input int g, input int n);
    logic [SOFT_W-1:0] data;
    for (int i = 0; i < LANES; i++) begin
      int b;
      b = n * LANES + i;
      if (b < z_of(g)) begin
        data[i*POST_W+:POST_W] = post_of[g][0][b];
      end else begin
        data[i*POST_W+:POST_W] = post_of[g][1][b-z_of(g)];
      end
    end
    return data;
  endfunction

  function automatic logic [HD_W-1:0] hard_beat(input int g, input int n);
    logic [HD_W-1:0] data;
    for (int i = 0; i < HD_W; i++) begin
      data[i] = tail_of(g) ? 1'b0 : hard_bit(g, 0, n * HD_W + i);
    end
    return data;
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

  // Section 13.5: round r punctures beat 2r + 1 in phases 0 and 2 and beat
  // 2r in phases 1 and 3, taken in the phase order 0, 2, 1, 3
  function automatic void family_masks(input int f, input int q, input int member);
    int order [PHASES] = '{0, 2, 1, 3};
    int pairs;

    pairs = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      frame_pm[f][phase] = '0;
    end
    for (int r = 0; r < q; r++) begin
      foreach (order[k]) begin
        if (pairs < member * q) begin
          frame_pm[f][order[k]][(order[k]%2==0)?2*r+1 : 2*r] = 1'b1;
        end
        pairs++;
      end
    end
  endfunction

  // Each phase sends 1 to min(2Q, P - 2Q) parity beats, and the mask bits
  // at and above 2Q are noise
  function automatic void draw_masks(input int f, input int q, input int kind);
    for (int phase = 0; phase < PHASES; phase++) begin
      int beats [$];
      int most;
      int count;

      most  = (P - 2 * q < 2 * q) ? P - 2 * q : 2 * q;
      count = (kind == MASKS_ONE) ? 1 : $urandom_range(most, 1);
      for (int n = 0; n < 2 * q; n++) begin
        beats.push_back(n);
      end
      beats.shuffle();
      frame_pm[f][phase] = punct_t'($urandom());
      for (int n = 0; n < 2 * q; n++) begin
        frame_pm[f][phase][beats[n]] = (n >= count);
      end
    end
  endfunction

  // Shifts 0 and Z - 1 are placed in every table, the rest drawn below Z
  task automatic add_frame(input int start, input int len, input int ctx, input int j, input int q,
                           input int mode, input int masks = 0);
    int f;
    int z;

    f          = frames++;
    z          = q * M / 4;
    frame_t[f] = $urandom_range(T_MAX, 1);
    frame_j[f] = j;
    frame_z[f] = z;
    frame_p[f] = P;
    if (masks == MASKS_RANDOM || masks == MASKS_ONE) begin
      draw_masks(f, q, masks);
    end else begin
      family_masks(f, q, masks);
    end
    $display("dmg_exit_tb: frame %0d at slot %0d, L %0d T %0d J %0d Z %0d P %0d W %0d context %0d",
             f, start, len, frame_t[f], j, z, P, W, ctx);
    if ((frame_pm[f][0] | frame_pm[f][1] | frame_pm[f][2] | frame_pm[f][3]) != '0) begin
      $display("dmg_exit_tb: frame %0d masks %h %h %h %h", f, frame_pm[f][0], frame_pm[f][1],
               frame_pm[f][2], frame_pm[f][3]);
    end
    for (int e = 0; e < T_MAX; e++) begin
      for (int jj = 0; jj < DL; jj++) begin
        for (int c = 0; c < COLS; c++) begin
          case ($urandom_range(
              3
          ))
            0:       frame_table[f][e][jj][c] = '0;
            1:       frame_table[f][e][jj][c] = shift_t'(z - 1);
            default: frame_table[f][e][jj][c] = shift_t'($urandom_range(z - 1));
          endcase
        end
      end
    end
    frame_table[f][0][0][0] = '0;
    frame_table[f][0][1][1] = shift_t'(z - 1);

    // Lanes Z and above hold noise that no output or count may read
    for (int p = 0; p < len; p++) begin
      int g;
      g           = start + p;
      pos_of[g]   = p;
      len_of[g]   = len;
      frame_of[g] = f;
      ctx_of[g]   = ctx_id_t'(ctx);
      cad_of[g]   = ($urandom_range(7) == 0);
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          if (n >= z) begin
            chan_of[g][c][n] = post_t'(int'($urandom_range(254)) - 127);
            post_of[g][c][n] = post_t'(int'($urandom_range(254)) - 127);
          end else if (c == 0 && p >= len - j + 1) begin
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
    unsat_ref.delete();
    corr_ref.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Grid, sequencer, store and code table models
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int ns;
    int nc;
    ns = slot;
    nc = cycle + 1;
    if (nc >= P) begin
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

    commit     = '0;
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
      req.quarter = quarter_t'(q_of(g) - 1);
      for (int n = 0; n < PARITY_BEATS; n++) begin
        req.sent[n] = sent_beat(g, n);
      end
      req.cadence = cad_of[g];
      req.bank    = BANK_W'(g % NB);
    end
  end

  assign exit_data = store[req.bank];

  // The code table answers a query combinationally from the frame context,
  // by the phase of the row block as the real table does
  always_comb begin
    int g;

    query_edges = '0;
    g           = slot - 1 - W;
    if (soft_query.valid && frame_of.exists(g)) begin
      int f;

      f = frame_of[g];
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          if (int'(soft_query.pos) >= j && j < frame_j[f]) begin
            int e;
            e = (int'(soft_query.phase) - j + T_MAX * frame_t[f]) % frame_t[f];
            query_edges[j][c].present = 1'b1;
            query_edges[j][c].pinned  = (c == 0) && (int'(soft_query.pos) - j >= len_of[g] - frame_j[f] + 1);
            query_edges[j][c].shift = frame_table[f][e][j][c];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (soft_query !== req || hard_query !== req || soft_bank !== req.bank ||
                  hard_bank !== req.bank)) begin
      errors++;
      $error("query or bank unlike the capture request");
    end
  end

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  function automatic void fail(input int g, input string what);
    errors++;
    if (pos_of.exists(g) && frame_p[frame_of[g]] + (tail_of(g) ? 2 * q_of(g) : 0) < COUNT_LAG) begin
      late_errors++;
    end
    $error("%s", what);
  endfunction

  function automatic void check_port(input bit variant_a, input int ps, input int pc,
                                     input logic tvalid, input logic [SOFT_W-1:0] tdata,
                                     input logic [OUT_USER_W-1:0] tuser, input logic tlast,
                                     input exit_stats_t stats);
    int                     g;
    int                     q;
    int                     sent;
    bit                     expect_valid;
    bit                     first;
    bit                     end_beat;
    bit                     tail;
    string                  name;
    logic  [    SOFT_W-1:0] expect_data;
    logic  [OUT_USER_W-1:0] expect_user;

    name         = variant_a ? "A" : "B";
    g            = ps - W - 2;
    expect_valid = 1'b0;
    first        = 1'b0;
    end_beat     = 1'b0;
    tail         = 1'b0;
    if (pos_of.exists(g)) begin
      q    = q_of(g);
      sent = sent_total(g);
      tail = tail_of(g);
      if (variant_a) begin
        expect_valid = tail ? (pc >= 2 * q && pc < 3 * q) : (pc < q);
        end_beat     = (pc == (tail ? 3 * q - 1 : q - 1));
      end else begin
        expect_valid = (pc < 2 * q + sent) && (!tail || pc >= 2 * q);
        end_beat     = (pc == 2 * q + sent - 1);
      end
      first = (pc == (tail ? 2 * q : 0));
    end

    checks++;
    if (tvalid !== expect_valid) begin
      fail(g, $sformatf(
           "%s slot %0d cycle %0d: TVALID %b, expected %b", name, ps, pc, tvalid, expect_valid));
      return;
    end
    if (!expect_valid) begin
      if (stats.valid !== 1'b0) begin
        fail(g, $sformatf("%s: stats valid without a first beat", name));
      end
      return;
    end

    if (!unsat_ref.exists(g)) begin
      unsat_ref[g] = unsat_count(g);
      corr_ref[g]  = corrected_count(g);
    end
    beats_seen[variant_a]++;
    if (variant_a) begin
      expect_data = SOFT_W'(hard_beat(g, pc - (tail ? 2 * q : 0)));
    end else if (pc < 2 * q) begin
      expect_data = soft_beat(g, pc);
    end else begin
      expect_data = soft_beat(g, 2 * q + parity_at(g, pc - 2 * q));
    end
    expect_user = '0;
    expect_user[OUT_SOF] = first && (pos_of[g] == 0);
    expect_user[OUT_TAIL] = tail;
    expect_user[OUT_UNSAT] = (unsat_ref[g] != 0);
    expect_user[OUT_CADENCE] = cad_of[g];
    if (tdata !== expect_data) begin
      fail(g, $sformatf(
           "%s position %0d beat %0d: data %h, expected %h", name, pos_of[g], pc, tdata, expect_data
           ));
    end
    if (tuser !== expect_user) begin
      fail(
          g, $sformatf(
          "%s position %0d beat %0d: TUSER %b, expected %b", name, pos_of[g], pc, tuser, expect_user
          ));
    end
    if (tlast !== (end_beat && pos_of[g] == len_of[g] - 1)) begin
      fail(g, $sformatf("%s position %0d beat %0d: TLAST %b", name, pos_of[g], pc, tlast));
    end
    if (stats.valid !== first) begin
      fail(g, $sformatf("%s position %0d beat %0d: stats valid %b", name, pos_of[g], pc, stats.valid
           ));
    end
    if (first) begin
      positions_seen[variant_a]++;
      if (!variant_a) begin
        unsat_positions += (unsat_ref[g] != 0);
        zero_positions += (unsat_ref[g] == 0);
        if (tail) begin
          tails_seen[q-1]++;
        end
        if (sent < 2 * q) begin
          punct_seen[pos_of[g]%PHASES]++;
          punct_tails += tail;
          if (pos_of[g] == len_of[g] - 1) begin
            punct_ends[pos_of[g]%PHASES]++;
          end
        end
        short_slots += (frame_p[frame_of[g]] < 4 * q);
      end
      if (stats.unsat !== UNSAT_W'(unsat_ref[g]) || stats.unsat_flag !== (unsat_ref[g] != 0) ||
          stats.corrected !== CORR_W'(corr_ref[g])) begin
        fail(g, $sformatf(
             "%s position %0d Z %0d P %0d: counts %0d/%0d, expected %0d/%0d",
             name,
             pos_of[g],
             z_of(
                 g
             ),
             frame_p[frame_of[g]],
             stats.unsat,
             stats.corrected,
             unsat_ref[g],
             corr_ref[g]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    int ps;
    int pc;

    if (!rst_n) begin
      if (soft_tvalid !== 1'b0 || soft_stats.valid !== 1'b0 || hard_tvalid !== 1'b0 ||
          hard_stats.valid !== 1'b0) begin
        errors++;
        $error("output valid during reset");
      end
    end else begin
      // Port time of this clock is one cycle after the grid
      ps = slot;
      pc = cycle + 1;
      if (pc >= P) begin
        pc = 0;
        ps = slot + 1;
      end
      check_port(1'b0, ps, pc, soft_tvalid, soft_tdata, soft_tuser, soft_tlast, soft_stats);
      check_port(1'b1, ps, pc, hard_tvalid, SOFT_W'(hard_tdata), hard_tuser, hard_tlast,
                 hard_stats);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The grid changes P and W only while no position is in flight
  task automatic set_grid(input int new_p, input int new_w);
    wait (cycle == 0);
    @(negedge clk);
    while (cycle != P - 1) @(negedge clk);
    P = new_p;
    W = new_w;
  endtask

  // Frames of the drawn Z back to back, so Z changes across frame boundaries,
  // with the masks of kinds[n] or none
  task automatic episode(input int new_p, input int quarters[$], input int kinds[$] = {});
    int start;
    int len;
    int ctx;

    if (new_p < p_min) begin
      $display("dmg_exit_tb: P %0d skipped, below +PMIN=%0d", new_p, p_min);
      return;
    end
    set_grid(new_p, $urandom_range(W_MAX, W_MIN));
    start = slot + 2;
    ctx   = $urandom_range(CONTEXTS - 1);
    foreach (quarters[n]) begin
      len = $urandom_range(20, L_MIN);
      add_frame(start, len, ctx, $urandom_range(J_MAX, J_MIN), quarters[n], $urandom_range(2),
                (n < kinds.size()) ? kinds[n] : 0);
      start += len;
      ctx = (ctx + 1) % CONTEXTS;
    end
    // Slots run on across episodes, so the next episode waits for the largest
    // window to drain, and no position of this one is in reach of a larger W
    wait (slot == start + W_MAX + 4);
  endtask

  initial begin
    int start;
    int len;
    int p;
    int q;
    int qs[$];
    int seed;

    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = SEED;
    end
    void'($urandom(seed));
    if (!$value$plusargs("PMIN=%d", p_min)) begin
      p_min = P_MIN;
    end
    errors          = 0;
    late_errors     = 0;
    checks          = 0;
    frames          = 0;
    unsat_positions = 0;
    zero_positions  = 0;
    beats_seen      = '{0, 0};
    positions_seen  = '{0, 0};
    tails_seen      = '{0, 0, 0, 0};
    punct_seen      = '{0, 0, 0, 0};
    punct_tails     = 0;
    punct_ends      = '{0, 0, 0, 0};
    short_slots     = 0;
    P               = 16;
    W               = 6;
    $display("dmg_exit_tb: M %0d seed %0d", M, seed);

    // Family masks at Z = M against the table of section 13.5
    for (int member = 0; member <= 4; member++) begin
      family_masks(FRAMES - 1, 4, member);
      for (int phase = 0; phase < PHASES; phase++) begin
        if (frame_pm[FRAMES-1][phase] !== FAMILY_PM[member][phase]) begin
          errors++;
          $error("member %0d phase %0d: mask %h, the table gives %h", member, phase,
                 frame_pm[FRAMES-1][phase], FAMILY_PM[member][phase]);
        end
      end
    end
    slot  = 0;
    cycle = 0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every Z at P = 16, then the tight slots P = 4Q and a drawn P
    episode(16, '{4, 1, 2, 3});
    episode(8, '{2, 1, 2});
    episode(12, '{3, 1, 3});
    episode(9, '{1, 2});
    episode(10, '{2, 1});
    episode(11, '{1, 2, 1});
    p = $urandom_range(40, P_MIN);
    qs.delete();
    repeat (3) begin
      q = $urandom_range((p / 4 < 4) ? p / 4 : 4, 1);
      qs.push_back(q);
    end
    episode(p, qs);

    // Punctured frames back to back with unpunctured ones, then the smallest
    // P of each Z: P = 3Q at Q = 4 and 3 with Q parity beats punctured in
    // every phase, one parity beat sent in every phase, and drawn masks
    episode(16, '{4, 3, 4, 2, 4}, '{MASKS_RANDOM, 0, 1, MASKS_RANDOM, 0});
    episode(12, '{4, 4, 2, 4}, '{4, 4, MASKS_RANDOM, MASKS_ONE});
    episode(9, '{3, 3, 1, 3}, '{4, MASKS_ONE, MASKS_RANDOM, 4});
    episode(15, '{4, 4, 3}, '{1, MASKS_RANDOM, MASKS_RANDOM});
    episode(10, '{3, 2, 3}, '{MASKS_RANDOM, MASKS_RANDOM, 3});
    episode(8, '{2, 1, 2}, '{MASKS_RANDOM, MASKS_ONE, MASKS_RANDOM});

    // Reset in the middle of a frame
    set_grid(16, 6);
    start = slot + 2;
    len   = $urandom_range(20, 16);
    add_frame(start, len, 1'b0, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1), 0,
              MASKS_RANDOM);
    wait (slot == start + W + 6 && cycle == 4);
    @(negedge clk);
    rst_n = 1'b0;
    drop_all();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // First frame after reset, in the slot after the release
    start = slot + 1;
    len   = 16;
    add_frame(start, len, 1'b1, $urandom_range(J_MAX, J_MIN), $urandom_range(4, 1), 1,
              MASKS_RANDOM);
    wait (slot == start + len + W + 4);
    @(negedge clk);

    $display(
        "dmg_exit_tb: %0d/%0d positions and %0d/%0d beats in variants B/A, %0d with UNSAT, %0d clean",
        positions_seen[0], positions_seen[1], beats_seen[0], beats_seen[1], unsat_positions,
        zero_positions);
    $display("dmg_exit_tb: tail positions at Q = 1 to 4: %0d %0d %0d %0d", tails_seen[0],
             tails_seen[1], tails_seen[2], tails_seen[3]);
    $display("dmg_exit_tb: punctured positions in phases 0 to 3: %0d %0d %0d %0d, %0d tails",
             punct_seen[0], punct_seen[1], punct_seen[2], punct_seen[3], punct_tails);
    $display("dmg_exit_tb: punctured last positions in phases 0 to 3: %0d %0d %0d %0d",
             punct_ends[0], punct_ends[1], punct_ends[2], punct_ends[3]);
    $display("dmg_exit_tb: %0d positions in slots shorter than 4Q", short_slots);
    $display(
        "dmg_exit_tb: %0d of the failures at positions whose first beat is due before cycle %0d",
        late_errors, COUNT_LAG);
    $display("dmg_exit_tb: counted from the start of the slot before it");
    if (unsat_positions == 0 || zero_positions == 0) begin
      errors++;
      $error("run did not reach both flagged and clean positions");
    end
    if (p_min <= 8 && (tails_seen[0] == 0 || tails_seen[1] == 0 || tails_seen[2] == 0 ||
                       tails_seen[3] == 0)) begin
      errors++;
      $error("run did not reach tail positions at every Z");
    end
    if (p_min <= 9 && (punct_seen[0] == 0 || punct_seen[1] == 0 || punct_seen[2] == 0 ||
                       punct_seen[3] == 0 || punct_tails == 0 || short_slots == 0 ||
                       punct_ends[0] == 0 || punct_ends[1] == 0 || punct_ends[2] == 0 ||
                       punct_ends[3] == 0)) begin
      errors++;
      $error(
          "run did not reach punctured positions and frame ends in every phase, punctured tails and P < 4Q");
    end
    $display("dmg_exit_tb M=%0d: %0d passed, %0d failed", M, checks - errors, errors);
    $finish;
  end

endmodule
