// =============================================================================
// dmg_row_processor_tb.sv : row processor against a behavioural check model
// =============================================================================

// Scratch values in the model and stimulus are wider than the slices taken.
// verilator lint_off UNUSEDSIGNAL

module dmg_row_processor_tb;
  import dmg_pkg::*;

  localparam int unsigned LATENCY = 4;
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int unsigned RANDOM_ISSUES = 400;
  localparam int unsigned BURST = 16;
  localparam int unsigned DRAIN = LATENCY + 4;
  localparam int NONE = 1000;
  localparam int SMALL_POST = 6;
  localparam int unsigned NOISE_W = 128;

  typedef post_t [GROUPS-1:0][COLS-1:0][M-1:0] post_row_t;

  typedef enum int {
    SHIFT_ZERO,
    SHIFT_LAST,
    SHIFT_EQUAL,
    SHIFT_RANDOM,
    SHIFT_MODES
  } shift_mode_e;

  typedef enum int {
    POST_RANDOM,
    POST_SMALL,
    POST_CONSTANT,
    POST_PLUS,
    POST_MINUS,
    POST_SATURATED,
    POST_ZERO,
    POST_EVEN,
    POST_EVEN_FLIP,
    POST_EVEN_ZERO,
    POST_MODES
  } post_mode_e;

  typedef enum int {
    STATE_FIRST,
    STATE_FIRST_STALE,
    STATE_RANDOM,
    STATE_TIE,
    STATE_ZERO,
    STATE_MODES
  } state_mode_e;

  typedef enum int {
    SHAPE_WINDOW,
    SHAPE_SCATTER,
    SHAPE_MODES
  } shape_e;

  typedef struct {
    shift_mode_e shift_mode;
    post_mode_e  post_mode;
    state_mode_e state_mode;
    shape_e      shape;
    int unsigned degree;
    bit          pin;
    quarter_t    quarter;
  } scenario_t;

  typedef struct {
    int unsigned                        due;
    int unsigned                        size;
    group_sel_t                         sel;
    issue_edges_t                       edges;
    logic [ENTRY_W-1:0]                 entry;
    delta_row_t                         delta;
    msg_row_t                           state;
    logic [M-1:0][EDGES-1:0][MAG_W-1:0] magnitude;
    logic [M-1:0][MAG_W-1:0]            smallest;
    quarter_t                           quarter;
    bit                                 read_unsat;
    bit                                 odd_lane;
    bit                                 zero_lane;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic       clk;
  logic       rst_n;
  issue_t     issue;
  post_row_t  issue_post;
  msg_row_t   issue_state;
  wb_req_t    wb_req;
  msg_write_t msg_write;

  dmg_row_processor u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue),
      .issue_post (issue_post),
      .issue_state(issue_state),
      .wb_req     (wb_req),
      .msg_write  (msg_write)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Every clock passes through next_cycle, which counts it
  int unsigned cycle;

  // ---------------------------------------------------------------------------
  // Tally
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned issued = 0;
  int unsigned results = 0;
  int unsigned dropped = 0;
  int unsigned tie_lanes = 0;
  int unsigned clipped_lanes = 0;
  int unsigned degree_seen[EDGES+1];
  int unsigned size_seen[QUARTERS];
  int unsigned zero_shift_seen[QUARTERS];
  int unsigned last_shift_seen[QUARTERS];
  int unsigned masked_checked = 0;
  int unsigned read_satisfied = 0;
  int unsigned read_satisfied_small = 0;
  int unsigned read_satisfied_pinned = 0;
  int unsigned read_satisfied_absent = 0;
  int unsigned read_odd_only = 0;
  int unsigned read_zero_only = 0;

  expect_t expected[$];

  // Returns 1 when the failure should be printed
  function automatic bit tally(input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    return !ok && (failed <= PRINT_LIMIT);
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // One check at a time, straight from the row update rules. Only checks
  // and bits below Z are modelled, because the rest are not used.
  function automatic void model_row(input issue_t in, input post_row_t post, input msg_row_t state,
                                    output expect_t want);
    int size;

    size          = QUARTER * (int'(in.quarter) + 1);
    want.due      = 0;
    want.size     = size;
    want.sel      = in.sel;
    want.edges    = in.edges;
    want.entry    = in.entry;
    want.state    = '0;
    want.smallest = '0;
    want.quarter  = in.quarter;
    want.odd_lane  = 1'b0;
    want.zero_lane = 1'b0;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        want.delta[k][c] = '0;
      end
    end

    // Read flag: sign parity and zero posteriors over the present edges of
    // every check below Z
    for (int r = 0; r < size; r++) begin
      bit parity;

      parity = 1'b0;
      for (int e = 0; e < EDGES; e++) begin
        edge_t link;
        int    lambda;

        link = in.edges[e/COLS][e%COLS];
        if (link.present) begin
          lambda = int'(post[e/COLS][e%COLS][(r+int'(link.shift))%size]);
          parity ^= (lambda < 0);
          if (lambda == 0) begin
            want.zero_lane = 1'b1;
          end
        end
      end
      if (parity) begin
        want.odd_lane = 1'b1;
      end
    end
    want.read_unsat = want.odd_lane || want.zero_lane;

    for (int r = 0; r < size; r++) begin
      bit live[EDGES];
      int bit_index[EDGES];
      int old_value[EDGES];
      bit sign_q[EDGES];
      int magnitude[EDGES];
      int low1;
      int low2;
      int low_edge;

      for (int e = 0; e < EDGES; e++) begin
        edge_t link;
        int    lambda;
        int    stored;
        int    q;

        link         = in.edges[e/COLS][e%COLS];
        live[e]      = link.present;
        bit_index[e] = (r + int'(link.shift)) % size;
        old_value[e] = 0;
        sign_q[e]    = 1'b0;
        magnitude[e] = 0;
        if (live[e]) begin
          lambda = int'(post[e/COLS][e%COLS][bit_index[e]]);
          if (!in.first) begin
            stored       = (int'(state[r].idx) == e) ? int'(state[r].min2) : int'(state[r].min1);
            old_value[e] = state[r].sign[e] ? -stored : stored;
          end
          q            = lambda - old_value[e];
          sign_q[e]    = (q < 0);
          magnitude[e] = (q < 0) ? -q : q;
          if (magnitude[e] > MAG_MAX) begin
            magnitude[e] = MAG_MAX;
            clipped_lanes++;
          end
        end
      end

      want.magnitude[r] = '0;
      low1              = NONE;
      low2              = NONE;
      low_edge          = -1;
      for (int e = 0; e < EDGES; e++) begin
        if (live[e] && (magnitude[e] < low1)) begin
          low1     = magnitude[e];
          low_edge = e;
        end
      end
      for (int e = 0; e < EDGES; e++) begin
        if (live[e] && (e != low_edge) && (magnitude[e] < low2)) begin
          low2 = magnitude[e];
        end
      end
      if (low1 == low2) begin
        tie_lanes++;
      end

      for (int e = 0; e < EDGES; e++) begin
        int new_magnitude;
        int new_value;
        bit new_sign;

        if (live[e]) begin
          new_magnitude = ((e == low_edge) ? low2 : low1) - int'(BETA);
          if (new_magnitude < 0) begin
            new_magnitude = 0;
          end
          new_sign = 1'b0;
          for (int f = 0; f < EDGES; f++) begin
            if (live[f] && (f != e)) begin
              new_sign ^= sign_q[f];
            end
          end
          new_value = new_sign ? -new_magnitude : new_magnitude;

          want.delta[e/COLS][e%COLS][bit_index[e]] = delta_t'(new_value - old_value[e]);
          want.state[r].sign[e] = new_sign;
          want.magnitude[r][e] = MAG_W'(magnitude[e]);
        end
      end

      want.state[r].min1 = MAG_W'((low1 > int'(BETA)) ? low1 - int'(BETA) : 0);
      want.state[r].min2 = MAG_W'((low2 > int'(BETA)) ? low2 - int'(BETA) : 0);
      want.state[r].idx  = EDGE_W'(low_edge);
      want.smallest[r]   = MAG_W'(low1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int random_post(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic scenario_t random_scenario();
    scenario_t scenario;
    scenario.shift_mode = shift_mode_e'($urandom_range(SHIFT_MODES - 1));
    scenario.post_mode  = post_mode_e'($urandom_range(POST_MODES - 1));
    scenario.state_mode = state_mode_e'($urandom_range(STATE_MODES - 1));
    scenario.shape      = shape_e'($urandom_range(SHAPE_MODES - 1));
    scenario.degree     = COLS * (1 + $urandom_range(GROUPS - 1));
    scenario.pin        = ($urandom_range(3) == 0);
    scenario.quarter    = quarter_t'($urandom_range(QUARTERS - 1));
    return scenario;
  endfunction

  function automatic issue_edges_t make_edges(input scenario_t scenario);
    issue_edges_t             edges;
    logic         [EDGES-1:0] present;
    int                       order   [EDGES];
    int                       newest;
    int                       size;
    shift_t                   common;

    present = '0;
    if (scenario.shape == SHAPE_WINDOW) begin
      // Positions t, t-1, ... fill consecutive bank groups, both columns each
      newest = int'($urandom_range(GROUPS - 1));
      for (int j = 0; j < int'(scenario.degree / COLS); j++) begin
        int group;
        group = (newest - j + GROUPS) % GROUPS;
        for (int c = 0; c < COLS; c++) begin
          present[COLS*group+c] = 1'b1;
        end
      end
    end else begin
      for (int e = 0; e < EDGES; e++) begin
        order[e] = e;
      end
      for (int e = EDGES - 1; e > 0; e--) begin
        int pick;
        int hold;
        pick        = int'($urandom_range(e));
        hold        = order[e];
        order[e]    = order[pick];
        order[pick] = hold;
      end
      for (int n = 0; n < int'(scenario.degree); n++) begin
        present[order[n]] = 1'b1;
      end
    end

    // Shifts stay below Z, the size of the issue
    size   = QUARTER * (int'(scenario.quarter) + 1);
    common = shift_t'($urandom_range(size - 1));
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        edges[k][c].present = present[COLS*k+c];
        edges[k][c].pinned = scenario.pin && present[COLS*k+c] && (c == 0) &&
            ($urandom_range(1) == 1);
        case (scenario.shift_mode)
          SHIFT_ZERO:  edges[k][c].shift = '0;
          SHIFT_LAST:  edges[k][c].shift = shift_t'(size - 1);
          SHIFT_EQUAL: edges[k][c].shift = common;
          default:     edges[k][c].shift = shift_t'($urandom_range(size - 1));
        endcase
      end
    end
    return edges;
  endfunction

  function automatic post_row_t make_post(input scenario_t scenario, input issue_edges_t edges);
    post_row_t post;
    int        constant;
    int        size;

    constant = random_post(-POST_MAX, POST_MAX);
    size     = QUARTER * (int'(scenario.quarter) + 1);
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          int value;
          if (!edges[k][c].present || (n >= size)) begin
            // Absent columns and bits at and above Z hold whatever the bank
            // holds, zero and -128 included
            value = ($urandom_range(3) == 0) ? 0 : random_post(-POST_MAX - 1, POST_MAX);
          end else if (edges[k][c].pinned) begin
            value = POST_MAX;
          end else begin
            case (scenario.post_mode)
              POST_SMALL:     value = random_post(-SMALL_POST, SMALL_POST);
              POST_CONSTANT:  value = constant;
              POST_PLUS:      value = POST_MAX;
              POST_MINUS:     value = -POST_MAX;
              POST_SATURATED: value = ($urandom_range(1) == 1) ? POST_MAX : -POST_MAX;
              POST_ZERO:      value = 0;
              default:        value = random_post(-POST_MAX, POST_MAX);
            endcase
          end
          post[k][c][n] = post_t'(value);
        end
      end
    end
    if (scenario.post_mode inside {POST_EVEN, POST_EVEN_FLIP, POST_EVEN_ZERO}) begin
      make_even(scenario, edges, post);
    end
    return post;
  endfunction

  // Every check below Z gets nonzero posteriors of even sign parity on its
  // present columns that are not pinned. One check may then get one sign
  // flipped or one posterior of 0 with the parity kept.
  function automatic void make_even(input scenario_t scenario, input issue_edges_t edges,
                                    inout post_row_t post);
    int size;
    int defect;

    size   = QUARTER * (int'(scenario.quarter) + 1);
    defect = int'($urandom_range(size - 1));
    for (int r = 0; r < size; r++) begin
      int free  [$];
      int value [EDGES];
      bit parity;

      for (int e = 0; e < EDGES; e++) begin
        if (edges[e/COLS][e%COLS].present && !edges[e/COLS][e%COLS].pinned) begin
          free.push_back(e);
        end
      end
      parity = 1'b0;
      foreach (free[i]) begin
        int magnitude;

        magnitude = random_post(1, POST_MAX);
        if (i == free.size() - 1) begin
          value[free[i]] = parity ? -magnitude : magnitude;
        end else begin
          value[free[i]] = ($urandom_range(1) == 1) ? -magnitude : magnitude;
        end
        parity ^= (value[free[i]] < 0);
      end

      if ((r == defect) && (free.size() != 0)) begin
        int pick;

        pick = int'($urandom_range(free.size() - 1));
        if (scenario.post_mode == POST_EVEN_FLIP) begin
          value[free[pick]] = -value[free[pick]];
        end else if (scenario.post_mode == POST_EVEN_ZERO) begin
          // A negative one taken to 0 takes another sign with it
          if (value[free[pick]] < 0) begin
            value[free[(pick+1)%free.size()]] = -value[free[(pick+1)%free.size()]];
          end
          value[free[pick]] = 0;
        end
      end

      foreach (free[i]) begin
        edge_t link;

        link = edges[free[i]/COLS][free[i]%COLS];
        post[free[i]/COLS][free[i]%COLS][(r+int'(link.shift))%size] = post_t'(value[free[i]]);
      end
    end
  endfunction

  function automatic msg_row_t make_state(input scenario_t scenario, input issue_edges_t edges);
    msg_row_t             state;
    logic     [EDGES-1:0] present;
    int                   live    [$];

    for (int e = 0; e < EDGES; e++) begin
      present[e] = edges[e/COLS][e%COLS].present;
      if (present[e]) begin
        live.push_back(e);
      end
    end

    for (int r = 0; r < M; r++) begin
      logic [NOISE_W-1:0] stale;
      int                 low;
      int                 high;

      stale = noise();
      low = int'($urandom_range(MAG_MAX));
      high = int'($urandom_range(MAG_MAX, low));
      state[r].min1 = MAG_W'(low);
      state[r].min2 = MAG_W'((scenario.state_mode == STATE_TIE) ? low : high);
      state[r].idx = EDGE_W'(live[$urandom_range(live.size()-1)]);
      state[r].sign = EDGES'($urandom) & present;
      case (scenario.state_mode)
        STATE_FIRST, STATE_ZERO: state[r] = '0;
        STATE_FIRST_STALE:       state[r] = stale[$bits(msg_state_t)-1:0];
        default:                 ;
      endcase
    end
    return state;
  endfunction

  function automatic logic [NOISE_W-1:0] noise();
    logic [NOISE_W-1:0] bits;
    for (int n = 0; n < NOISE_W; n += 32) begin
      bits[n+:32] = $urandom;
    end
    return bits;
  endfunction

  task automatic drive_bubble();
    logic   [NOISE_W-1:0] bits;
    issue_t               bubble;

    bits         = noise();
    bubble       = bits[$bits(issue_t)-1:0];
    bubble.valid = 1'b0;
    issue        = bubble;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int n = 0; n < M; n++) begin
          issue_post[k][c][n] = post_t'($urandom);
        end
      end
    end
    for (int r = 0; r < M; r++) begin
      bits           = noise();
      issue_state[r] = bits[$bits(msg_state_t)-1:0];
    end
  endtask

  // Drives one issue in the current cycle, and records its result unless the
  // design is in reset and must drop it.
  task automatic drive_issue(input scenario_t scenario, input bit record);
    issue_t  request;
    expect_t want;

    request.valid = 1'b1;
    request.first = (scenario.state_mode == STATE_FIRST) || (scenario.state_mode == STATE_FIRST_STALE);
    request.entry = ENTRY_W'($urandom);
    request.quarter = scenario.quarter;
    request.sel = group_sel_t'($urandom);
    request.edges = make_edges(scenario);
    foreach (request.forward[k, c]) begin
      request.forward[k][c] = qsn_amount(request.edges[k][c].shift, request.quarter, 1'b0);
    end

    issue = request;
    issue_post = make_post(scenario, request.edges);
    issue_state = make_state(scenario, request.edges);

    if (record) begin
      model_row(request, issue_post, issue_state, want);
      want.due = cycle + LATENCY;
      expected.push_back(want);
      issued++;
      degree_seen[scenario.degree]++;
      size_seen[scenario.quarter]++;
      if (scenario.shift_mode == SHIFT_ZERO) begin
        zero_shift_seen[scenario.quarter]++;
      end
      if (scenario.shift_mode == SHIFT_LAST) begin
        last_shift_seen[scenario.quarter]++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic compare_result(input expect_t want);
    logic [EDGES-1:0] present;

    results++;
    for (int e = 0; e < EDGES; e++) begin
      present[e] = want.edges[e/COLS][e%COLS].present;
    end

    if (tally((wb_req.valid === 1'b1) && (msg_write.valid === 1'b1))) begin
      $display("MISMATCH cycle %0d: result valid missing (wb %b, msg %b)", cycle, wb_req.valid,
               msg_write.valid);
    end
    if (tally(wb_req.sel === want.sel)) begin
      $display("MISMATCH cycle %0d: sel %h, expected %h", cycle, wb_req.sel, want.sel);
    end
    if (tally(wb_req.edges === want.edges)) begin
      $display("MISMATCH cycle %0d: edges %h, expected %h", cycle, wb_req.edges, want.edges);
    end
    if (tally(msg_write.entry === want.entry)) begin
      $display("MISMATCH cycle %0d: entry %0d, expected %0d", cycle, msg_write.entry, want.entry);
    end
    if (tally(wb_req.quarter === want.quarter)) begin
      $display("MISMATCH cycle %0d: quarter %0d, expected %0d", cycle, wb_req.quarter,
               want.quarter);
    end
    if (tally(wb_req.read_unsat === want.read_unsat)) begin
      $display("MISMATCH cycle %0d: read_unsat %b, expected %b (odd lane %b, zero lane %b)", cycle,
               wb_req.read_unsat, want.read_unsat, want.odd_lane, want.zero_lane);
    end
    if (!want.read_unsat) begin
      read_satisfied++;
      if (want.size < M) begin
        read_satisfied_small++;
      end
      if (present != '1) begin
        read_satisfied_absent++;
      end
      foreach (want.edges[k, c]) begin
        if (want.edges[k][c].present && want.edges[k][c].pinned) begin
          read_satisfied_pinned++;
          break;
        end
      end
    end else if (!want.zero_lane) begin
      read_odd_only++;
    end else if (!want.odd_lane) begin
      read_zero_only++;
    end

    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        bit column_ok;

        column_ok = 1'b1;
        for (int n = 0; n < int'(want.size); n++) begin
          if (wb_req.delta[k][c][n] !== want.delta[k][c][n]) begin
            column_ok = 1'b0;
          end
        end
        if (tally(column_ok)) begin
          for (int n = 0; n < int'(want.size); n++) begin
            if (wb_req.delta[k][c][n] !== want.delta[k][c][n]) begin
              $display(
                  "MISMATCH cycle %0d: delta group %0d column %0d bit %0d is %0d, expected %0d",
                  cycle, k, c, n, wb_req.delta[k][c][n], want.delta[k][c][n]);
              break;
            end
          end
        end
      end
    end

    for (int r = 0; r < int'(want.size); r++) begin
      msg_state_t got;
      msg_state_t model;
      bit         ok;

      got = msg_write.state[r];
      model = want.state[r];
      ok = !$isunknown(got) && (got.min1 == model.min1) && (got.min2 == model.min2) &&
          (got.sign == model.sign);
      // Any present edge holding the smallest magnitude is a valid idx
      if (ok) begin
        ok = present[got.idx] && (want.magnitude[r][got.idx] == want.smallest[r]);
      end
      if (tally(ok)) begin
        $display("MISMATCH cycle %0d: state lane %0d is %p, expected %p", cycle, r, got, model);
      end
    end
  endtask

  // Check lanes at and above Z must hand no delta to the inverse shift. Their
  // effect cannot be seen below Z at the outputs, so the deltas of the issue
  // in the update step are read inside the design.
  task automatic check_masked();
    foreach (expected[n]) begin
      if (expected[n].due == cycle + 1) begin
        bit quiet;

        quiet = 1'b1;
        for (int e = 0; e < EDGES; e++) begin
          for (int r = int'(expected[n].size); r < M; r++) begin
            if (u_dut.check_delta[e][r] !== '0) begin
              quiet = 1'b0;
            end
          end
        end
        if (expected[n].size < M) begin
          masked_checked++;
          if (tally(quiet)) begin
            $display("MISMATCH cycle %0d: a check lane at or above Z = %0d wrote a delta", cycle,
                     expected[n].size);
          end
        end
      end
    end
  endtask

  task automatic check_outputs();
    check_masked();
    if ((expected.size() != 0) && (expected[0].due < cycle)) begin
      if (tally(1'b0)) begin
        $display("MISMATCH cycle %0d: result due at %0d was skipped", cycle, expected[0].due);
      end
      void'(expected.pop_front());
    end

    if ((expected.size() != 0) && (expected[0].due == cycle)) begin
      compare_result(expected.pop_front());
    end else if (tally((wb_req.valid === 1'b0) && (msg_write.valid === 1'b0))) begin
      $display("MISMATCH cycle %0d: result without an issue (wb %b, msg %b)", cycle, wb_req.valid,
               msg_write.valid);
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic directed_issues();
    scenario_t   scenario;
    int unsigned count;

    count = 0;
    for (int s = 0; s < SHIFT_MODES; s++) begin
      for (int p = 0; p < POST_MODES; p++) begin
        for (int t = 0; t < STATE_MODES; t++) begin
          scenario.shift_mode = shift_mode_e'(s);
          scenario.post_mode  = post_mode_e'(p);
          scenario.state_mode = state_mode_e'(t);
          scenario.shape      = shape_e'(count % SHAPE_MODES);
          scenario.degree     = COLS * (1 + (count / SHAPE_MODES) % GROUPS);
          scenario.pin        = (count % 3 == 0);
          scenario.quarter    = quarter_t'(count % QUARTERS);
          next_cycle();
          drive_issue(scenario, 1'b1);
          count++;
        end
      end
    end
  endtask

  task automatic random_issues(input int unsigned total);
    int unsigned gap_mode;
    int unsigned gap;

    gap_mode = 0;
    for (int unsigned n = 0; n < total; n++) begin
      if (n % BURST == 0) begin
        gap_mode = $urandom_range(3);
      end
      case (gap_mode)
        0:       gap = 0;
        1:       gap = ($urandom_range(1) == 0) ? 0 : 1;
        2:       gap = $urandom_range(3);
        default: gap = $urandom_range(LATENCY + 2);
      endcase
      repeat (gap) begin
        next_cycle();
        drive_bubble();
      end
      next_cycle();
      drive_issue(random_scenario(), 1'b1);
    end
  endtask

  // Reset lands between clock edges with results in flight. Issues offered
  // during reset must be dropped, and the issue in the first cycle after the
  // release must come out at the normal latency.
  task automatic reset_in_traffic(input int unsigned lead, input int unsigned hold);
    repeat (lead) begin
      next_cycle();
      drive_issue(random_scenario(), 1'b1);
    end

    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    dropped += expected.size();
    expected.delete();
    #1;
    if (tally((wb_req.valid === 1'b0) && (msg_write.valid === 1'b0))) begin
      $display("MISMATCH: result valid high after reset assertion");
    end

    repeat (hold) begin
      next_cycle();
      drive_issue(random_scenario(), 1'b0);
    end

    next_cycle();
    rst_n = 1'b1;
    drive_issue(random_scenario(), 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned random_total;

    if (!$value$plusargs("issues=%d", random_total)) begin
      random_total = RANDOM_ISSUES;
    end

    cycle = 0;
    rst_n = 1'b0;
    drive_bubble();
    repeat (3) begin
      next_cycle();
      drive_bubble();
    end

    // Power-on release with an issue in the first cycle
    next_cycle();
    rst_n = 1'b1;
    drive_issue(random_scenario(), 1'b1);

    directed_issues();
    random_issues(random_total / 2);
    reset_in_traffic(LATENCY + 1, 2);
    random_issues(random_total / 4);
    reset_in_traffic(2, 1);
    random_issues(random_total - random_total / 2 - random_total / 4);

    repeat (DRAIN) begin
      next_cycle();
      drive_bubble();
    end

    if (tally((expected.size() == 0) && (results != 0) && (results + dropped == issued))) begin
      $display("MISMATCH: %0d issued, %0d dropped by reset, %0d checked, %0d left", issued,
               dropped, results, expected.size());
    end

    // Directed cases that must have been reached
    if (tally((tie_lanes != 0) && (clipped_lanes != 0))) begin
      $display("MISMATCH: %0d tie lanes and %0d clipped lanes seen", tie_lanes, clipped_lanes);
    end
    for (int degree = COLS; degree <= EDGES; degree += COLS) begin
      if (tally(degree_seen[degree] != 0)) begin
        $display("MISMATCH: no issue of degree %0d", degree);
      end
    end

    for (int q = 0; q < QUARTERS; q++) begin
      if (tally(
              (size_seen[q] != 0) && (zero_shift_seen[q] != 0) && (last_shift_seen[q] != 0)
          )) begin
        $display("MISMATCH: Z = %0d had %0d issues, %0d with shift 0 and %0d with shift Z-1",
                 QUARTER * (q + 1), size_seen[q], zero_shift_seen[q], last_shift_seen[q]);
      end
    end
    if (tally(masked_checked != 0)) begin
      $display("MISMATCH: no issue below Z = M had its masked lanes checked");
    end
    if (tally(
            (read_satisfied_small != 0) && (read_satisfied_pinned != 0) &&
            (read_satisfied_absent != 0) && (read_odd_only != 0) && (read_zero_only != 0)
        )) begin
      $display("MISMATCH: read flag cases missing, %0d satisfied below Z = M, %0d with a pinned",
               read_satisfied_small, read_satisfied_pinned);
      $display("MISMATCH: column, %0d with an absent edge, %0d odd only, %0d zero only",
               read_satisfied_absent, read_odd_only, read_zero_only);
    end

    $display("dmg_row_processor_tb M=%0d: %0d issues, %0d dropped by reset", M, issued, dropped);
    $display("dmg_row_processor_tb M=%0d: issues at Q = 1/2/3/4 %0d/%0d/%0d/%0d, %0d masked checks",
             M, size_seen[0], size_seen[1], size_seen[2], size_seen[3], masked_checked);
    $display("dmg_row_processor_tb M=%0d: degrees 2/4/6/8 %0d/%0d/%0d/%0d", M, degree_seen[2],
             degree_seen[4], degree_seen[6], degree_seen[8]);
    $display("dmg_row_processor_tb M=%0d: %0d tie lanes, %0d clipped lanes", M, tie_lanes,
             clipped_lanes);
    $display("dmg_row_processor_tb M=%0d: read flag satisfied %0d (%0d below Z = M, %0d pinned, %0d absent), unsatisfied by parity alone %0d, by a zero alone %0d",
             M, read_satisfied, read_satisfied_small, read_satisfied_pinned,
             read_satisfied_absent, read_odd_only, read_zero_only);
    $display("dmg_row_processor_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    if (failed != 0) begin
      $fatal(1, "dmg_row_processor_tb failed");
    end
    $finish;
  end

endmodule

// verilator lint_on UNUSEDSIGNAL
