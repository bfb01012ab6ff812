// =============================================================================
// dmg_model_selftest_pairs.svh : pair issue, write-back order and fit rules
// =============================================================================

// -----------------------------------------------------------------------------
// Engine set-up
// -----------------------------------------------------------------------------
// Positions 0, 1 and 2 of the engine's posterior store stand for a bit x of
// row block A alone, a bit y that both row blocks update and a bit v of row
// block B alone. Every lane holds the same value, and every shift is 0.
localparam int POS_X = 0;
localparam int POS_Y = 1;
localparam int POS_V = 2;

function automatic void fill_position(dmg_engine engine, int position, int value);
  for (int r = 0; r < M; r++) engine.lam[position * BITS + r] = byte'(value);
endfunction

function automatic bit position_holds(dmg_engine engine, int position, int value);
  for (int r = 0; r < M; r++)
    if (engine.lam[position * BITS + r] != byte'(value)) return 0;
  return 1;
endfunction

// Two edges, one on each of the given positions, information column
function automatic void stage_two(dmg_engine engine, int first, int second);
  engine.clear_edges();
  engine.z = M;
  foreach (engine.present[e]) begin
    if (e != 2 * first && e != 2 * second) continue;
    engine.present[e]  = 1;
    engine.writable[e] = 1;
    engine.base[e]     = (e / 2) * BITS;
    engine.shift[e]    = 0;
  end
endfunction

// Row block A on processor 0 (x, y) and B on processor 1 (y, v), first
// visits, both issued at cycle 10
function automatic dmg_engine run_pair(int x, int y, int v);
  dmg_engine engine = new();
  fill_position(engine, POS_X, x);
  fill_position(engine, POS_Y, y);
  fill_position(engine, POS_V, v);
  engine.land(10);
  stage_two(engine, POS_X, POS_Y);
  engine.issue(10, 0, 1, 0);
  stage_two(engine, POS_Y, POS_V);
  engine.issue(10, 1, 1, 1);
  return engine;
endfunction

// -----------------------------------------------------------------------------
// Write-back of a pair (Codec Specification, sections 6.3 and 6.4)
// -----------------------------------------------------------------------------
// With first visits, r_old = 0 and each row block of two edges sends to each
// edge the other edge's magnitude less 1 with the other edge's sign.
//
// Rail +127: x = 20, y = 120, v = -10. A gives y +19 and x +30; B gives y -9
// and v +30. y = sat(sat(120 + 19) - 9) = 118, where sat(120 + 19 - 9) = 127
// and B first would give sat(sat(120 - 9) + 19) = 127. x = 50, v = 20.
//
// Rail -127: x = -20, y = -120, v = 10. A gives y -19 and x -30; B gives y +9
// and v -30. y = sat(sat(-139) + 9) = -118, x = -50, v = -20.
//
// Inside the rails: x = 20, y = 15, v = 25. A gives y +19 and x +14; B reads
// y = 15, not A's 34, so y is its smaller edge: y +24 and v +14. y = 58,
// x = 34, v = 39 (v would be 55 had B seen A's write-back).
function automatic void test_pair_writeback();
  int cases[3][6] = '{
    '{ 20,  120, -10,  50,  118,  20},
    '{-20, -120,  10, -50, -118, -20},
    '{ 20,   15,  25,  34,   58,  39}
  };
  foreach (cases[k]) begin
    dmg_engine engine = run_pair(cases[k][0], cases[k][1], cases[k][2]);
    string     name   = $sformatf("pair x = %0d, y = %0d, v = %0d", cases[k][0], cases[k][1], cases[k][2]);
    engine.land(14);
    check(position_holds(engine, POS_X, cases[k][0]) && position_holds(engine, POS_Y, cases[k][1]) &&
          position_holds(engine, POS_V, cases[k][2]), $sformatf("%s: nothing lands before cycle 15", name));
    engine.land(15);
    check(position_holds(engine, POS_X, cases[k][3]), $sformatf("%s: x becomes %0d, reads %0d", name, cases[k][3],
                                                                engine.lam[POS_X * BITS]));
    check(position_holds(engine, POS_Y, cases[k][4]), $sformatf("%s: y becomes %0d, reads %0d", name, cases[k][4],
                                                                engine.lam[POS_Y * BITS]));
    check(position_holds(engine, POS_V, cases[k][5]), $sformatf("%s: v becomes %0d, reads %0d", name, cases[k][5],
                                                                engine.lam[POS_V * BITS]));
  end
endfunction

// An issue at cycle 0 on x = 20 and y = 10 writes x = 29 at cycle 5. A probe
// on x and v = 25 at cycle 4 still reads x = 20, its smaller edge, and sends
// v +19 (v = 44); at cycle 5 it reads x = 29, so v is its smaller edge and v
// gets +28 (v = 53).
function automatic void test_visibility();
  int probe[2]    = '{4, 5};
  int expected[2] = '{44, 53};
  foreach (probe[k]) begin
    dmg_engine engine = new();
    fill_position(engine, POS_X, 20);
    fill_position(engine, POS_Y, 10);
    fill_position(engine, POS_V, 25);
    engine.land(0);
    stage_two(engine, POS_X, POS_Y);
    engine.issue(0, 0, 1);
    engine.land(probe[k]);
    stage_two(engine, POS_X, POS_V);
    engine.issue(probe[k], 1, 1);
    engine.land(probe[k] + D);
    check(position_holds(engine, POS_V, expected[k]),
          $sformatf("probe at cycle %0d: v becomes %0d, reads %0d", probe[k], expected[k], engine.lam[POS_V * BITS]));
  end
endfunction

// -----------------------------------------------------------------------------
// Pair schedule (Codec Specification, section 5.1)
// -----------------------------------------------------------------------------
// Cycle of each issue of slot g relative to cycle 0 of g, processor and window
// index, in issue order. W = 5, I = 2, P = 16: N = 3, S = 5, and processor 1
// is idle in step 2 of each pass. W = 16, I = 2, P = 16: N = 8, S = 8, and
// pass 1 spills into cycles 0 and 1 of slot g + 1.
typedef struct {
  int offset;
  int processor;
  int index;
} issue_t;

function automatic void expected_issues(int w, output issue_t issues[$]);
  issue_t five[] = '{
    '{2, 0, 0}, '{2, 1, 1}, '{3, 0, 2}, '{3, 1, 3}, '{4, 0, 4},
    '{7, 0, 0}, '{7, 1, 1}, '{8, 0, 2}, '{8, 1, 3}, '{9, 0, 4}
  };
  issue_t sixteen[] = '{
    '{ 2, 0,  0}, '{ 2, 1,  1}, '{ 3, 0,  2}, '{ 3, 1,  3}, '{ 4, 0,  4}, '{ 4, 1,  5}, '{ 5, 0,  6}, '{ 5, 1,  7},
    '{ 6, 0,  8}, '{ 6, 1,  9}, '{ 7, 0, 10}, '{ 7, 1, 11}, '{ 8, 0, 12}, '{ 8, 1, 13}, '{ 9, 0, 14}, '{ 9, 1, 15},
    '{10, 0,  0}, '{10, 1,  1}, '{11, 0,  2}, '{11, 1,  3}, '{12, 0,  4}, '{12, 1,  5}, '{13, 0,  6}, '{13, 1,  7},
    '{14, 0,  8}, '{14, 1,  9}, '{15, 0, 10}, '{15, 1, 11}, '{16, 0, 12}, '{16, 1, 13}, '{17, 0, 14}, '{17, 1, 15}
  };
  issues.delete();
  if (w == 5) foreach (five[k]) issues.push_back(five[k]);
  else foreach (sixteen[k]) issues.push_back(sixteen[k]);
endfunction

// Issues of slot g in a trace whose slot 0 starts at cycle origin: those
// from cycle A of g to cycle A - 1 of g + 1
function automatic int schedule_faults(dmg_engine engine, longint origin, int w, int period, int g, output string first);
  issue_t want[$];
  int     got   = 0;
  int     wrong = 0;
  expected_issues(w, want);
  first = "";
  foreach (engine.trace_cycle[n]) begin
    longint relative = engine.trace_cycle[n] - origin - wide(g * period);
    if (relative < A || relative >= period + A) continue;
    if (got >= want.size() || relative != want[got].offset || engine.trace_processor[n] != want[got].processor ||
        engine.trace_row[n] != g - w + want[got].index) begin
      if (wrong == 0)
        first = $sformatf("issue %0d at cycle %0d, processor %0d, row block %0d", got, relative,
                          engine.trace_processor[n], engine.trace_row[n]);
      wrong++;
    end
    got++;
  end
  if (got != want.size()) begin
    if (wrong == 0) first = $sformatf("%0d issues, %0d expected", got, want.size());
    wrong++;
  end
  return wrong;
endfunction

function automatic dmg_cfg pair_set(int w, int l);
  dmg_cfg set = new(2);
  set.W = w;
  set.I = 2;
  set.P = 16;
  set.L = l;
  return set;
endfunction

// The offline decoder and the cycle model of an R = 2 decoder, slot 20 of a
// frame of L = 32 whose whole window exists in that slot
function automatic void test_pair_schedule(int w);
  dmg_cfg    set    = pair_set(w, 32);
  dmg_engine engine = new();
  bench      b      = new(0, 2);
  sent_frame f;
  byte       llr[];
  byte       post[];
  string     first;
  string     name   = $sformatf("pair schedule, W = %0d", w);

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  llr = new[set.L * BITS];
  foreach (llr[k]) llr[k] = byte'(int'($urandom_range(62)) - 31);
  engine.tracing = 1;
  check(dmg_engine::decode_frame(set, llr, post, D, engine) == CODE_OK, $sformatf("%s: offline decode ran", name));
  check(schedule_faults(engine, 0, w, set.P, 20, first) == 0, $sformatf("%s, offline decoder: %s", name, first));

  b.reset();
  b.apply(set);
  b.run_bus();
  b.model.engine.tracing = 1;
  f = b.send(set, b.cycle + 2, 2);
  b.run_quiet();
  check(schedule_faults(b.model.engine, b.model.origin, w, set.P, 20, first) == 0,
        $sformatf("%s, cycle model: %s", name, first));
  check_frame(b, f, name, 0);
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Frames in flight and run-time R
// -----------------------------------------------------------------------------
// Frames of L = 16 at W = 16 back to back: a position leaves W + 2 = 18 slots
// after it arrives, so three frames are in flight. DEC_ACTIVE of W = 16, I = 2,
// T = 3, J = 4, P = 16 reads 0x00104B20 (W[4] in bit 11).
function automatic void test_three_frames();
  dmg_cfg    set  = pair_set(16, 16);
  bench      b    = new(0, 2);
  sent_frame sent[$];
  string     name = "three frames in flight";
  b.reset();
  b.apply(set);
  b.run_bus();
  for (int n = 0; n < 5; n++) sent.push_back(b.send(set, b.cycle + 2 + wide(n * set.L * set.P), n % 3));
  b.run_quiet();
  foreach (sent[n]) check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), n % 3 == 0);
  b.read(ADDR_DEC_ACTIVE);
  b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
  b.run_bus();
  check(b.reads[0] == 32'h0010_4B20, $sformatf("%s: DEC_ACTIVE %h", name, b.reads[0]));
  check(b.reads[1] == 5 * 16, $sformatf("%s: CNT_POSITIONS %0d", name, b.reads[1]));
  check_bench(b, name);
endfunction

// A model of the other R than the build's decodes through its registers and
// cycle model as its offline decoder does, and reports its own CAPABILITY
function automatic void test_other_rows();
  int        rows = 3 - R_BUILD;
  bench      b    = new(0, rows);
  dmg_cfg    set  = new(rows);
  sent_frame f;
  string     name = $sformatf("R = %0d model in an R = %0d build", rows, R_BUILD);
  set.draw(40, 16, 32);
  b.reset();
  b.read(ADDR_CAPABILITY);
  b.read(ADDR_PARAM);
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 2, 2);
  b.run_quiet();
  check(b.reads[0] == (capability_fields(rows) | 32'(M) << 16), $sformatf("%s: CAPABILITY %h", name, b.reads[0]));
  check(b.reads[1] == (32'(M) | param_fields(rows)), $sformatf("%s: PARAM %h", name, b.reads[1]));
  check_frame(b, f, {name, ", ", set.describe()}, 0);
  check_bench(b, name);
endfunction
