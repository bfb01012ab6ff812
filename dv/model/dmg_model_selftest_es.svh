// =============================================================================
// dmg_model_selftest_es.svh : early-stopping flags, skips and registers
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Z = M, J = 4 and the shipped table of T = 3
function automatic dmg_cfg es_set(int rows, int w, int i, int p, int l, int es = 1);
  dmg_cfg set = new(rows);
  set.W  = w;
  set.I  = i;
  set.P  = p;
  set.L  = l;
  set.ES = es;
  return set;
endfunction

// The all-zero codeword at full strength, every read sign 0
function automatic void zero_word(sent_frame f);
  foreach (f.word[t]) f.word[t] = '0;
  foreach (f.llr[k]) f.llr[k] = byte'(CHAN_MAX);
endfunction

// Cycle of the given offset from cycle A of slot g
function automatic longint slot_cycle(bench b, int g, int offset);
  return b.model.origin + wide(g * b.model.applied.P + A + offset);
endfunction

function automatic bit [31:0] read_now(bench b, int addr);
  b.read(addr);
  b.run_bus();
  return b.reads[b.reads.size() - 1];
endfunction

// Steps of slot g against the expected processors that issue and skip at
// each offset from cycle A. Offsets left out must show neither.
function automatic int step_faults(bench b, int g, int period, bit [R_MOST-1:0] issued[],
                                   bit [R_MOST-1:0] skipped[], output string first);
  int wrong = 0;
  first = "";
  for (int offset = 0; offset < period; offset++) begin
    longint          at        = slot_cycle(b, g, offset);
    bit [R_MOST-1:0] got_issue = '0;
    bit [R_MOST-1:0] got_skip  = '0;
    bit [R_MOST-1:0] want_issue = offset < issued.size() ? issued[offset] : '0;
    bit [R_MOST-1:0] want_skip  = offset < skipped.size() ? skipped[offset] : '0;
    foreach (b.step_cycle[n])
      if (b.step_cycle[n] == at) begin
        got_issue = b.step_issued[n];
        got_skip  = b.step_skipped[n];
      end
    if (got_issue != want_issue || got_skip != want_skip) begin
      if (wrong == 0)
        first = $sformatf("slot %0d offset %0d: issued %b skipped %b, expected %b and %b", g, offset, got_issue,
                          got_skip, want_issue, want_skip);
      wrong++;
    end
  end
  return wrong;
endfunction

function automatic int count_events(bench b, dmg_es_kind_e kind);
  int count = 0;
  for (int k = 0; k < b.model.num_es_events(); k++)
    if (b.model.get_es_event(k).kind == kind) count++;
  return count;
endfunction

// First clean passes: pass 0 in every slot but the one given, which has the
// pass given, each reported at c_i
function automatic int first_clean_faults(bench b, int odd_slot, int odd_pass);
  int wrong = 0;
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    int          pass = item.slot == odd_slot ? odd_pass : 0;
    if (item.kind != ES_FIRST_CLEAN) continue;
    if (item.pass != pass ||
        item.cycle != slot_cycle(b, item.slot, pass * b.model.applied.spacing() + b.model.applied.steps() - 1 + F))
      wrong++;
  end
  return wrong;
endfunction

function automatic void check_es_counts(bench b, int frame, longint issued, longint skipped, string name);
  check(b.model.issued_of(frame) == issued && b.model.skipped_of(frame) == skipped,
        $sformatf("%s: frame %0d issued %0d and skipped %0d, %0d and %0d expected", name, frame,
                  b.model.issued_of(frame), b.model.skipped_of(frame), issued, skipped));
endfunction

// Beats, decisions equal to the codeword and no UNSAT flag, for frames whose
// neighbours change their skips, so the lone offline decoder does not apply
function automatic void check_decisions(bench b, sent_frame f, string name);
  int flagged = 0;
  check(f.beats_seen == f.beats_due(b.model.variant_a),
        $sformatf("%s: %0d of %0d beats out", name, f.beats_seen, f.beats_due(b.model.variant_a)));
  check(b.decision_mismatches(f) == 0, $sformatf("%s: %0d decisions differ from the codeword", name,
                                                b.decision_mismatches(f)));
  foreach (f.user[t]) flagged += f.user[t][2];
  check(flagged == 0, $sformatf("%s: %0d positions flagged UNSAT", name, flagged));
endfunction

// -----------------------------------------------------------------------------
// Registers (Deming-LDPC Interface, section 3.2)
// -----------------------------------------------------------------------------
// DEC_ACTIVE of the reset set with ES = 1: W 8, I 2 in bits 7:4, T 3 in 10:8,
// J 4 in 14:12, ES in 15 and P 16 in 23:16, 0x0010C328. It changes two cycles
// after the start of frame that takes the set.
function automatic void test_es_registers();
  bench      b   = new();
  dmg_cfg    set = new();
  sent_frame f;
  bit [31:0] value;
  string     name = "ES registers";

  b.reset();
  b.read(ADDR_CFG_ES);
  b.read(ADDR_COUNTERS + 4 * CNT_SKIP);
  b.read(ADDR_VERSION);
  b.run_bus();
  check(b.reads[0] == 0 && !b.read_errors[0], $sformatf("%s: CFG_ES after reset %h", name, b.reads[0]));
  check(b.reads[1] == 0 && !b.read_errors[1], $sformatf("%s: CNT_SKIP after reset %h", name, b.reads[1]));
  check(b.reads[2] == 32'h0000_0104, $sformatf("%s: VERSION %h", name, b.reads[2]));

  void'(b.access_now(1, ADDR_CFG_ES, 32'hFFFF_FFFF));
  check(b.access_now(0, ADDR_CFG_ES) == 1, "CFG_ES holds bit 0 alone");
  b.model.tick(1, 0, '0, '0, 0, 1, 1, 1, 12'(ADDR_CFG_ES), 32'h0, 4'b1110, 0, '0, 0);
  b.cycle++;
  check(b.access_now(0, ADDR_CFG_ES) == 1, "CFG_ES kept by a write without byte 0");
  void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_SKIP, 0));
  check(b.model.exp_pslverr == 0, "CNT_SKIP takes a clearing write");
  void'(b.access_now(1, ADDR_CFG_ES, 0));
  check(b.access_now(0, ADDR_CFG_ES) == 0, "CFG_ES cleared");

  // The reset set with ES = 1 skips nothing: c_0 is cycle A + 9, pass 1 ends at A + 8
  set.ES = 1;
  b.apply(set);
  b.run_bus();
  check(b.access_now(0, ADDR_DEC_ACTIVE) == (32'h0010_4028 | 32'(SHIPPED_T) << 8), "DEC_ACTIVE before the take");
  f = b.send(set, b.cycle + 3, 1);
  b.run_until(f.start + 1);
  value = b.access_now(0, ADDR_DEC_ACTIVE);
  check(value == (32'h0010_4028 | 32'(SHIPPED_T) << 8), $sformatf("%s: DEC_ACTIVE %h one cycle after the start", name,
                                                                  value));
  value = b.access_now(0, ADDR_DEC_ACTIVE);
  check(value == (32'h0010_C028 | 32'(SHIPPED_T) << 8), $sformatf("%s: DEC_ACTIVE %h two cycles after the start",
                                                                  name, value));
  b.run_quiet();
  check_frame(b, f, {name, ", reset set"}, 0);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 0, "the reset set with ES = 1 skips nothing");
  check_es_counts(b, 0, 2 * 8 * set.L, 0, name);

  // Reset clears CFG_ES and the applied ES
  b.reset();
  b.read(ADDR_CFG_ES);
  b.read(ADDR_DEC_ACTIVE);
  b.run_bus();
  check(b.reads[b.reads.size() - 2] == 0 && !b.reads[b.reads.size() - 1][15], $sformatf("%s: ES after reset", name));
  check_bench(b, name);
endfunction

// ENC_ACTIVE bit 15 is the ES of the newest encoder frame's set, and the
// decoder's DEC_ACTIVE keeps its own
function automatic void test_es_encoder_active();
  enc_bench b   = new(20);
  dmg_cfg   set = new();
  enc_plan  plan;
  string    name = "ENC_ACTIVE with ES";
  set.L  = 16;
  set.ES = 1;
  b.reset();
  b.write(ADDR_CFG_ES, 1);
  b.apply_enc(set);
  b.read(ADDR_ENC_ACTIVE);
  b.run_bus();
  check(!b.reads[0][15], $sformatf("%s: ENC_ACTIVE %h before a frame takes the set", name, b.reads[0]));
  plan = b.add(set, 1);
  b.run_out();
  b.read(ADDR_ENC_ACTIVE);
  b.read(ADDR_DEC_ACTIVE);
  b.run_bus();
  check(b.reads[1] == (active_fields(set) | 32'h8000), $sformatf("%s: ENC_ACTIVE %h", name, b.reads[1]));
  check(!b.reads[2][15], $sformatf("%s: DEC_ACTIVE %h", name, b.reads[2]));
  check_coded(plan, name);
  check_enc_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Flags of one row block (Codec Specification, section 12.1)
// -----------------------------------------------------------------------------
// Eight edges on positions 0 to 3, both columns, every shift 0, so edge e is
// column e mod 2 of position e div 2 and lane r of each edge is bit r
function automatic void stage_eight(dmg_engine engine, int z = M);
  engine.clear_edges();
  engine.z = z;
  for (int e = 0; e < EDGES; e++) begin
    engine.present[e]  = 1;
    engine.writable[e] = 1;
    engine.base[e]     = (e / 2) * BITS + (e % 2) * z;
    engine.shift[e]    = 0;
  end
endfunction

function automatic void fill_edge(dmg_engine engine, int e, int value, int z = M);
  for (int r = 0; r < z; r++) engine.lam[(e / 2) * BITS + (e % 2) * z + r] = byte'(value);
endfunction

function automatic bit edge_holds(dmg_engine engine, int e, int value, int z = M);
  for (int r = 0; r < z; r++)
    if (engine.lam[(e / 2) * BITS + (e % 2) * z + r] != byte'(value)) return 0;
  return 1;
endfunction

function automatic void fill_all(dmg_engine engine, int value, int z = M);
  for (int e = 0; e < EDGES; e++) fill_edge(engine, e, value, z);
endfunction

// Every edge of the engine holds the values given, edge order
function automatic bit edges_hold(dmg_engine engine, int values[EDGES], int z = M);
  for (int e = 0; e < EDGES; e++)
    if (!edge_holds(engine, e, values[e], z)) return 0;
  return 1;
endfunction

// Issues at cycle now, lands at now + D and returns the one flag reported
function automatic bit land_flag(dmg_engine engine, longint now, output int tag);
  engine.land(now + D);
  tag = -1;
  if (engine.landed_tag.size() != 1) return 0;
  tag = engine.landed_tag.pop_front();
  return engine.landed_flip.pop_front();
endfunction

// Cases, each lane alike:
//   L7: min1 0, min2 3, idx e0, signs 0, so r_old is +3 on e0 and 0 elsewhere.
//       Reads e0 +1, e1 +1, the rest +20: q is -2 on e0 (sign 1) and +1 on e1,
//       so min1 1 at e1, min2 2, parity 1. e0 gets 0 - 3 and becomes -2, e1
//       gets -1 - 0 and becomes 0, the rest get 0. The read is satisfied, the
//       write-back flag is raised. The new state is min1 0, min2 1, idx e1,
//       signs 0xFE. A second issue reads e0 -2 and e1 0, so its read is
//       unsatisfied, and it writes nothing new (r_old -1 on e1 and 0 elsewhere,
//       q -2 and +1 again).
//   L8: first visit, e5 0 and the rest +20: min1 0 at e5, e5 gets +19, the
//       rest get 0. No sign changes, but the read is unsatisfied.
//   Odd parity: first visit, e3 -20, the rest +20: min1 = min2 = 20, e3 gets
//       +19 (-1), the rest -19 (+1). Unsatisfied, no sign changes.
//   Flip: first visit, e6 -5, the rest +20: e6 gets +19 (14), the rest -4
//       (16). Unsatisfied, and the flag is raised.
function automatic void test_es_engine();
  dmg_engine engine;
  int        tag;
  bit        flag;
  int        after_l7[EDGES]   = '{-2, 0, 20, 20, 20, 20, 20, 20};
  int        after_l8[EDGES]   = '{20, 20, 20, 20, 20, 19, 20, 20};
  int        after_odd[EDGES]  = '{1, 1, 1, -1, 1, 1, 1, 1};
  int        after_flip[EDGES] = '{16, 16, 16, 16, 16, 16, 14, 16};
  int        after_wide[EDGES] = '{39, 39, 39, 39, 39, 39, 39, 39};
  bit        state_ok;

  // L7
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 0, 1);
  fill_edge(engine, 1, 1);
  for (int r = 0; r < M; r++) begin
    engine.min1[r]  = 0;
    engine.min2[r]  = 3;
    engine.idx[r]   = 0;
    engine.signs[r] = 0;
  end
  engine.land(10);
  stage_eight(engine);
  engine.tag = 7;
  engine.issue(10, 0, 0);
  check(engine.read_satisfied && !engine.read_zero, "L7: read signs satisfy the checks");
  flag = land_flag(engine, 10, tag);
  check(flag && tag == 7, $sformatf("L7: write-back flag %0d with tag %0d, raised with tag 7", flag, tag));
  check(edges_hold(engine, after_l7), $sformatf("L7: e0 becomes -2 and e1 0, reads %0d and %0d", engine.lam[0],
                                                engine.lam[M]));
  state_ok = 1;
  for (int r = 0; r < M; r++)
    if (engine.min1[r] != 0 || engine.min2[r] != 1 || engine.idx[r] != 1 || engine.signs[r] != 8'shFE) state_ok = 0;
  check(state_ok, $sformatf("L7: state min1 %0d min2 %0d idx %0d signs %h", engine.min1[0], engine.min2[0],
                            engine.idx[0], engine.signs[0]));
  stage_eight(engine);
  engine.tag = 8;
  engine.issue(15, 0, 0);
  check(!engine.read_satisfied && engine.read_zero, "L7: the next issue reads the broken check and a zero");
  flag = land_flag(engine, 15, tag);
  check(!flag && tag == 8 && edges_hold(engine, after_l7), "L7: the next issue writes no change");

  // L8
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 5, 0);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied && engine.read_zero, "L8: a posterior of 0 leaves the read unsatisfied");
  flag = land_flag(engine, 0, tag);
  check(!flag && edges_hold(engine, after_l8), $sformatf("L8: e5 becomes 19 (%0d) with no flag (%0d)",
                                                        engine.lam[2 * BITS + M], flag));

  // Odd parity
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 3, -20);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied && !engine.read_zero, "odd read parity is unsatisfied");
  flag = land_flag(engine, 0, tag);
  check(!flag && edges_hold(engine, after_odd), "odd read parity: every value moves by 19 and keeps its sign");

  // Flip
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 6, -5);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied, "a negative edge among positive ones is unsatisfied");
  flag = land_flag(engine, 0, tag);
  check(flag && edges_hold(engine, after_flip), "e6 -5 becomes +14 and raises the flag");

  // Z = M/2: bits 2Z and above hold 0 and -9, never read or written
  engine = new();
  fill_all(engine, 20, M / 2);
  for (int p = 0; p < DL; p++)
    for (int b = M; b < BITS; b++) engine.lam[p * BITS + b] = byte'(b % 2 ? -9 : 0);
  engine.land(0);
  stage_eight(engine, M / 2);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(engine.read_satisfied && !engine.read_zero, "Z = M/2: lanes above Z do not count");
  flag = land_flag(engine, 0, tag);
  check(!flag && edges_hold(engine, after_wide, M / 2), "Z = M/2: every lane below Z gets +19");
  state_ok = 1;
  for (int p = 0; p < DL; p++)
    for (int b = M; b < BITS; b++)
      if (engine.lam[p * BITS + b] != byte'(b % 2 ? -9 : 0)) state_ok = 0;
  check(state_ok, "Z = M/2: bits 2Z and above are left alone");

  // Pinned column: +127 reads as sign 0 and is never written. The other edge
  // gets +30, the sign of +127, so -20 becomes +10 and raises the flag.
  for (int sign = 0; sign < 2; sign++) begin
    engine = new();
    fill_position(engine, 0, 127);
    fill_position(engine, 1, sign ? -20 : 20);
    engine.land(0);
    stage_two(engine, 0, 1);
    engine.writable[0] = 0;
    engine.tag = 0;
    engine.issue(0, 0, 1);
    check(engine.read_satisfied == !sign, $sformatf("pinned +127 with %0d: read satisfied %0d", sign ? -20 : 20,
                                                    engine.read_satisfied));
    flag = land_flag(engine, 0, tag);
    check(flag == sign && position_holds(engine, 0, 127) && position_holds(engine, 1, sign ? 10 : 50),
          $sformatf("pinned +127 with %0d: the other edge gets +30 and the flag is %0d", sign ? -20 : 20, flag));
  end
endfunction

// -----------------------------------------------------------------------------
// Flags of a pair (Codec Specification, sections 6.4 and 12.1)
// -----------------------------------------------------------------------------
// A on processor 0 (x, y) and B on processor 1 (y, v), first visits at cycle
// 10, as in the pair write-back cases:
//   x -40, y 10, v 40: A gives x +9 and y -30, B gives y +30 and v +9. y goes
//   to -20 after A's delta alone but ends at 10, so neither flag is raised.
//   x -40, y 10, v -40: B gives y -30 and v +9, y ends at -50, and both flags
//   are raised because both write y.
//   x -5, y 40, v 40: A gives x +30 (25) and y -4, B gives +30 to both, so y is
//   66 and v 70. A's flag alone is raised.
function automatic void test_es_pair_flags();
  int cases[3][8] = '{
    '{-40, 10,  40, -31,  10, 49, 0, 0},
    '{-40, 10, -40, -31, -50, -31, 1, 1},
    '{ -5, 40,  40,  25,  66, 70, 1, 0}
  };
  foreach (cases[k]) begin
    dmg_engine engine = new();
    string     name   = $sformatf("pair flags x = %0d, y = %0d, v = %0d", cases[k][0], cases[k][1], cases[k][2]);
    fill_position(engine, POS_X, cases[k][0]);
    fill_position(engine, POS_Y, cases[k][1]);
    fill_position(engine, POS_V, cases[k][2]);
    engine.land(10);
    stage_two(engine, POS_X, POS_Y);
    engine.tag = 0;
    engine.issue(10, 0, 1, 0);
    stage_two(engine, POS_Y, POS_V);
    engine.tag = 1;
    engine.issue(10, 1, 1, 1);
    engine.land(15);
    check(position_holds(engine, POS_X, cases[k][3]) && position_holds(engine, POS_Y, cases[k][4]) &&
          position_holds(engine, POS_V, cases[k][5]), $sformatf("%s: posteriors %0d, %0d, %0d", name,
                                                               engine.lam[POS_X * BITS], engine.lam[POS_Y * BITS],
                                                               engine.lam[POS_V * BITS]));
    check(engine.landed_tag.size() == 2 && engine.landed_tag[0] == 0 && engine.landed_tag[1] == 1,
          $sformatf("%s: both write-backs reported in issue order", name));
    if (engine.landed_flip.size() == 2)
      check(engine.landed_flip[0] == cases[k][6] && engine.landed_flip[1] == cases[k][7],
            $sformatf("%s: flags %0d and %0d, %0d and %0d expected", name, engine.landed_flip[0],
                      engine.landed_flip[1], cases[k][6], cases[k][7]));
  end
endfunction

// -----------------------------------------------------------------------------
// Skip boundary at R = 2 (Codec Specification, section 12.2)
// -----------------------------------------------------------------------------
// W = 16, I = 2, P = 16, L = 20, a codeword at full strength, so every pass is
// clean. N = S = 8 and c_0 = A + 13: the steps at offsets 0 to 13 issue and
// the steps at offsets 14 and 15 (cycles 0 and 1 of the next slot) are
// skipped. Slot g skips the row blocks g-4 to g-1 of index 12 to 15 that
// exist, so every row block is skipped 4 times (80 in all) and issued 28
// times, 14 on each processor (280). Slot 18 is the first that skips in cycle
// 0 of slot 19 after 1 + 2 + 3 + 14 * 4 = 62 skips, so 18 remain.
//
// Slots 1 to 35 issue, each with its first clean pass 0 at c_0. Slots 5 to 23
// skip after an earlier step of pass 1 issued.
function automatic void test_es_boundary_pair();
  bench            b   = new(0, 2);
  dmg_cfg          set = es_set(2, 16, 2, 16, 20);
  sent_frame       f;
  longint          skip_at;
  bit [R_MOST-1:0] issued[16];
  bit [R_MOST-1:0] skipped[16];
  bit [31:0]       value[3];
  string           first;
  string           name = "ES boundary, R = 2, W = 16, I = 2";

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  foreach (issued[k]) begin
    issued[k]  = k <= 13 ? 2'b11 : 2'b00;
    skipped[k] = k <= 13 ? 2'b00 : 2'b11;
  end

  b.reset();
  b.apply(set);
  b.run_bus();
  b.log_steps = 1;
  f = b.send(set, b.cycle + 2, 0);

  // Clear in the cycle before the first increment of slot 18 lands
  b.run_until(f.start + 1);
  skip_at = slot_cycle(b, 18, 14);
  check(skip_at == f.start + 19 * 16, $sformatf("%s: the skip of slot 18 is at cycle 0 of slot 19", name));
  b.run_until(skip_at + 2);
  void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_SKIP, 0));
  foreach (value[k]) value[k] = b.access_now(0, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value[0] == 2 && value[1] == 4 && value[2] == 4,
        $sformatf("%s: CNT_SKIP %0d, %0d, %0d three to five cycles after the skip, 2, 4, 4 expected", name, value[0],
                  value[1], value[2]));
  b.run_quiet();

  check(step_faults(b, 18, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check(step_faults(b, 20, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 560, 80, name);
  check(b.model.processor_issued[0] == 280 && b.model.processor_issued[1] == 280,
        $sformatf("%s: processors issued %0d and %0d", name, b.model.processor_issued[0], b.model.processor_issued[1]));
  check(b.model.total_issued == 560 && b.model.total_skipped == 80, $sformatf("%s: totals", name));
  value[0] = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value[0] == 18, $sformatf("%s: CNT_SKIP %0d after the clear, 18 expected", name, value[0]));
  value[0] = read_now(b, ADDR_DEC_ACTIVE);
  check(value[0] == 32'h0010_CB20, $sformatf("%s: DEC_ACTIVE %h", name, value[0]));
  check(count_events(b, ES_FIRST_CLEAN) == 35 && first_clean_faults(b, -1, 0) == 0,
        $sformatf("%s: %0d first clean passes, %0d not pass 0 at c_0", name, count_events(b, ES_FIRST_CLEAN),
                  first_clean_faults(b, -1, 0)));
  check(count_events(b, ES_MID_PASS_SKIP) == 19, $sformatf("%s: %0d skips inside a pass", name,
                                                           count_events(b, ES_MID_PASS_SKIP)));
  check(count_events(b, ES_SPLIT_STEP) == 0 && count_events(b, ES_ZERO_READ) == 0 &&
        count_events(b, ES_FLIP_READ_CLEAN) == 0, $sformatf("%s: no other event", name));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Skip boundary at R = 1
// -----------------------------------------------------------------------------
// W = 8, I = 4, P = 32, L = 16: N = S = 8, c_0 = A + 13. Offsets 0 to 13 issue,
// 14 and 15 (indices 6 and 7 of pass 1) and the whole of passes 2 and 3 are
// skipped, the last two in cycles 0 and 1 of the next slot. Each row block is
// skipped 2 + 16 = 18 times (288) and issued 14 times (224). Pass 1 skips
// after an earlier step issued in slots 3 to 17. CNT_SKIP, set near its top,
// saturates.
function automatic void test_es_boundary_single();
  bench            b   = new(0, 1);
  dmg_cfg          set = es_set(1, 8, 4, 32, 16);
  sent_frame       f;
  bit [R_MOST-1:0] issued[32];
  bit [R_MOST-1:0] skipped[32];
  bit [31:0]       value;
  string           first;
  string           name = "ES boundary, R = 1, W = 8, I = 4";

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  foreach (issued[k]) begin
    issued[k]  = k <= 13 ? 2'b01 : 2'b00;
    skipped[k] = k <= 13 ? 2'b00 : 2'b01;
  end

  b.reset();
  b.apply(set);
  b.run_bus();
  b.log_steps = 1;
  f = b.send(set, b.cycle + 2, 0);
  b.run_until(f.start + 12 * 32);
  b.model.counters[CNT_SKIP] = 64'hFFFF_FFF0;
  b.run_quiet();

  check(step_faults(b, 12, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 224, 288, name);
  check(b.model.processor_issued[0] == 224 && b.model.processor_issued[1] == 0,
        $sformatf("%s: processors issued %0d and %0d", name, b.model.processor_issued[0], b.model.processor_issued[1]));
  value = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value == 32'hFFFF_FFFF, $sformatf("%s: CNT_SKIP %h saturates", name, value));
  check(count_events(b, ES_FIRST_CLEAN) == 23 && first_clean_faults(b, -1, 0) == 0,
        $sformatf("%s: %0d first clean passes", name, count_events(b, ES_FIRST_CLEAN)));
  check(count_events(b, ES_MID_PASS_SKIP) == 15, $sformatf("%s: %0d skips inside a pass", name,
                                                           count_events(b, ES_MID_PASS_SKIP)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// I = 4 at R = 2, with and without an erased beat
// -----------------------------------------------------------------------------
// W = 16, I = 4, P = 32, L = 20: N = S = 8 and c_0 = A + 13, so a slot skips
// indices 12 to 15 of pass 1 and passes 2 and 3 whole, and every row block is
// skipped 4 + 32 = 36 times (720) and issued 28 times, 14 on each processor.
//
// With beat 0 of position 15 missing, its first LANES information bits enter
// as 0. Row block 15 reads them in pass 0 of slot 16 (offset 7, processor
// 1), the only zero read, so that pass is not clean. Its write-back gives
// them +-30, and pass 1 reads them again with r_old +-30, so q is 0 and
// nothing changes: pass 1 is clean, c_1 = A + 21, and slot 16 skips indices
// 12 to 15 of pass 2 and pass 3 whole. Its window holds row blocks 0 to 15,
// so it skips 16 fewer (704) and each processor issues 8 more (288).
function automatic void test_es_noiseless_four(bit erase);
  bench      b   = new(0, 2);
  dmg_cfg    set = es_set(2, 16, 4, 32, 20);
  sent_frame f;
  int        skips = erase ? 704 : 720;
  int        each  = erase ? 288 : 280;
  bit [31:0] value;
  int        zero_reads[$];
  string     name = $sformatf("ES, R = 2, W = 16, I = 4%s", erase ? ", erased beat" : "");

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 2, 0);
  if (erase) f.faults.push_back('{15, 0, FAULT_MISSING});
  b.run_quiet();

  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 2 * each, skips, name);
  check(b.model.processor_issued[0] == each && b.model.processor_issued[1] == each,
        $sformatf("%s: processors issued %0d and %0d, %0d expected", name, b.model.processor_issued[0],
                  b.model.processor_issued[1], each));
  value = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value == skips, $sformatf("%s: CNT_SKIP %0d, %0d expected", name, value, skips));
  check(count_events(b, ES_FIRST_CLEAN) == 35 && first_clean_faults(b, erase ? 16 : -1, 1) == 0,
        $sformatf("%s: %0d first clean passes, %0d wrong", name, count_events(b, ES_FIRST_CLEAN),
                  first_clean_faults(b, erase ? 16 : -1, 1)));
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_ZERO_READ) zero_reads.push_back(item.slot * 100 + item.pass * 10 + item.processor);
  end
  if (erase)
    check(zero_reads.size() == 1 && zero_reads[0] == 1601, $sformatf("%s: zero reads %p, slot 16 pass 0 processor 1",
                                                                   name, zero_reads));
  else check(zero_reads.size() == 0, $sformatf("%s: %0d zero reads", name, zero_reads.size()));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// L7 in the cycle model
// -----------------------------------------------------------------------------
// W = 16, I = 2, P = 16, L = 24, the all-zero codeword. Before cycle A of
// slot 20 the state of row block 4 (index 0, processor 0) is staged in lane
// 5 as in the L7 engine case, on its edges into position 1, which no other
// row block of slot 20 reads. Pass 0
// reads satisfied signs but flips e0, pass 1 reads -2 and 0, so neither pass
// is clean and slot 20 issues every step. The other slots skip indices 12 to
// 15 of pass 1, 4 * 24 - 4 = 92 in all. Position 1 left the decoder in slot
// 18, so the output is the codeword.
function automatic void test_es_staged_flip();
  bench            b   = new(0, 2);
  dmg_cfg          set = es_set(2, 16, 2, 16, 24);
  sent_frame       f;
  int              lane  = 5;
  int              entry = 4 * M + lane;
  int              e0    = 2 * (1 % DL);
  int              address[2];
  bit [R_MOST-1:0] all[16];
  bit [R_MOST-1:0] none[16];
  bit [R_MOST-1:0] early[16];
  bit [R_MOST-1:0] late[16];
  int              flips = 0;
  int              zeros = 0;
  string           first;
  string           name = "L7 staged in slot 20";

  foreach (all[k]) begin
    all[k]   = 2'b11;
    none[k]  = 2'b00;
    early[k] = k <= 13 ? 2'b11 : 2'b00;
    late[k]  = k <= 13 ? 2'b00 : 2'b11;
  end
  b.reset();
  b.apply(set);
  b.run_bus();
  b.log_steps = 1;
  f = b.send(set, b.cycle + 2, 0);
  zero_word(f);

  // Row block 4 is frame position 4, its offset j = 3 edge is position 1 of phase 1
  b.run_until(f.start + 1);
  for (int c = 0; c < COLS; c++)
    address[c] = (1 % NB_MOST) * BITS + c * M + (lane + set.shift[1 % set.T][3][c]) % M;
  b.run_until(slot_cycle(b, 20, 0));
  b.model.engine.land(b.cycle);
  b.model.engine.lam[address[0]] = 8'sd1;
  b.model.engine.lam[address[1]] = 8'sd1;
  b.model.engine.min1[entry]     = 0;
  b.model.engine.min2[entry]     = 3;
  b.model.engine.idx[entry]      = byte'(e0);
  b.model.engine.signs[entry]    = 0;
  b.run_until(slot_cycle(b, 21, 0) - A);
  check(b.model.engine.lam[address[0]] == -2 && b.model.engine.lam[address[1]] == 0,
        $sformatf("%s: e0 and e1 end at %0d and %0d, -2 and 0 expected", name, b.model.engine.lam[address[0]],
                  b.model.engine.lam[address[1]]));
  check(b.model.engine.min1[entry] == 0 && b.model.engine.min2[entry] == 1 && b.model.engine.idx[entry] == e0 + 1 &&
        b.model.engine.signs[entry] == 8'shFB,
        $sformatf("%s: state min1 %0d min2 %0d idx %0d signs %h", name, b.model.engine.min1[entry],
                  b.model.engine.min2[entry], b.model.engine.idx[entry], b.model.engine.signs[entry]));
  b.run_quiet();

  check(step_faults(b, 19, set.P, early, late, first) == 0, $sformatf("%s: %s", name, first));
  check(step_faults(b, 20, set.P, all, none, first) == 0, $sformatf("%s: %s", name, first));
  check(step_faults(b, 21, set.P, early, late, first) == 0, $sformatf("%s: %s", name, first));
  check_decisions(b, f, name);
  check_es_counts(b, 0, 32 * 24 - 92, 92, name);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 92, $sformatf("%s: CNT_SKIP", name));
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_FLIP_READ_CLEAN) flips += item.slot == 20 && item.pass == 0 ? 1 : 100;
    if (item.kind == ES_ZERO_READ) zeros += item.slot == 20 && item.pass == 1 && item.processor == 0 ? 1 : 100;
  end
  check(flips == 1, $sformatf("%s: flip with satisfied reads %0d, once in slot 20 pass 0", name, flips));
  check(zeros == 1, $sformatf("%s: zero reads %0d, once in slot 20 pass 1", name, zeros));
  check(count_events(b, ES_FIRST_CLEAN) == 38, $sformatf("%s: %0d first clean passes, slots 1 to 39 but 20", name,
                                                         count_events(b, ES_FIRST_CLEAN)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Mixed contexts in one window
// -----------------------------------------------------------------------------
// Frames A (ES = 1), B (ES = 0) and C (ES = 1) of L = 16 back to back at
// W = 16, I = 2, P = 16, codewords at full strength. A and C are skipped 4
// times a row block (64 each), B never. Index pairs (12, 13) and (14, 15) of
// pass 1 straddle row blocks 15 and 16 in slots 19 and 17, where processor 0
// skips A and processor 1 issues B, and row blocks 31 and 32 in slots 35 and
// 33, where processor 0 issues B and processor 1 skips C.
//
// With erase, beat 0 of B's position 1 (row block 17) is missing. Pass 0 of
// slot 18 reads its zeros, and pass 1 only becomes clean at c_1 = A + 21,
// after the slot's last step, so A's row blocks 14 and 15 of indices 12 and
// 13 are not skipped there: A skips 62. B's pass state stops A's skips
// because a pass covers every frame in the window.
function automatic void test_es_mixed(bit erase);
  bench            b = new(0, 2);
  dmg_cfg          sets[3];
  sent_frame       sent[$];
  int              skips[3] = '{erase ? 62 : 64, 0, 64};
  int              split[$];
  bit [R_MOST-1:0] issued[16];
  bit [R_MOST-1:0] skipped[16];
  string           first;
  string           name = $sformatf("ES mixed contexts%s", erase ? ", erased beat in B" : "");

  foreach (sets[n]) sets[n] = es_set(2, 16, 2, 16, 16, n % 2 ? 0 : 1);
  b.reset();
  b.apply(sets[0]);
  b.run_bus();
  b.log_steps = 1;
  sent.push_back(b.send(sets[0], b.cycle + 2, 0));
  for (int n = 1; n < 3; n++) begin
    sent.push_back(b.send(sets[n], sent[n - 1].stop, 0));
    if (erase && n == 1) sent[1].faults.push_back('{1, 0, FAULT_MISSING});
    b.run_until(sent[n - 1].start + wide(2 * sets[n - 1].P));
    b.apply(sets[n]);
    b.run_bus();
    check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
  end
  b.run_quiet();

  foreach (sent[n]) begin
    string what = $sformatf("%s, frame %0d", name, n);
    if (erase && n == 0) check_decisions(b, sent[n], what);
    else check_frame(b, sent[n], what, 1);
    check_es_counts(b, n, 32 * 16 - skips[n], skips[n], name);
  end
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == skips[0] + skips[2], $sformatf("%s: CNT_SKIP", name));

  for (int k = 0; k < b.model.num_es_events(); k++)
    if (b.model.get_es_event(k).kind == ES_SPLIT_STEP) split.push_back(b.model.get_es_event(k).slot);
  check(split.size() == 4 && split[0] == 17 && split[1] == 19 && split[2] == 33 && split[3] == 35, $sformatf("%s: split steps in slots %p, 17, 19, 33 and 35 expected", name, split));

  // Slot 17: indices 12 to 15 are row blocks 13 to 15 of A and 16 of B
  foreach (issued[k]) begin
    issued[k]  = k <= 13 ? 2'b11 : k == 14 ? 2'b00 : 2'b10;
    skipped[k] = k <= 13 ? 2'b00 : k == 14 ? 2'b11 : 2'b01;
  end
  check(step_faults(b, 17, 16, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));

  // Slot 33: indices 12 to 14 are row blocks 29 to 31 of B and 15 is 32 of C
  issued[15]  = 2'b01;
  skipped[15] = 2'b10;
  issued[14]  = 2'b11;
  skipped[14] = 2'b00;
  check(step_faults(b, 33, 16, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));

  // Slot 18: row blocks 14 and 15 of A at indices 12 and 13, 16 and 17 of B
  foreach (issued[k]) begin
    issued[k]  = erase || k <= 13 ? 2'b11 : k == 14 ? 2'b00 : 2'b11;
    skipped[k] = erase || k != 14 ? 2'b00 : 2'b11;
  end
  check(step_faults(b, 18, 16, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// I = 1 and the reset set with ES, and ES = 0 beside them
// -----------------------------------------------------------------------------
// At R = 2 nothing is skipped with I = 1, nor at W = 8, I = 2 (c_0 = A + 9
// after the last step at A + 8). Each row block is issued W I times.
function automatic void test_es_single_pass();
  bench      b = new(0, 2);
  dmg_cfg    sets[3];
  sent_frame sent[$];
  string     name = "ES with I = 1";

  sets[0] = es_set(2, 8, 1, 16, 24, 1);
  sets[1] = es_set(2, 8, 2, 16, 20, 1);
  sets[2] = es_set(2, 8, 2, 16, 18, 0);
  b.reset();
  b.apply(sets[0]);
  b.run_bus();
  sent.push_back(b.send(sets[0], b.cycle + 2, 1));
  for (int n = 1; n < 3; n++) begin
    sent.push_back(b.send(sets[n], sent[n - 1].stop, 2));
    b.run_until(sent[n - 1].start + wide(2 * sets[n - 1].P));
    b.apply(sets[n]);
    b.run_bus();
    check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
  end
  b.run_quiet();
  foreach (sent[n]) begin
    check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), 0);
    check_es_counts(b, n, 8 * sets[n].I * sets[n].L, 0, name);
  end
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 0, $sformatf("%s: CNT_SKIP", name));
  check(count_events(b, ES_SINGLE_PASS) == 1, $sformatf("%s: %0d single-pass events", name,
                                                        count_events(b, ES_SINGLE_PASS)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Random sets against the offline decoder
// -----------------------------------------------------------------------------
// Channel values around the codeword with magnitudes 1 to 31, then one
// wrong sign for every four positions and one 0 for every eight, at random
// bits, so that passes turn clean at random points of a slot at every M
function automatic void mild_noise(sent_frame f);
  foreach (f.llr[k]) begin
    int value = 1 + $urandom_range(30);
    f.llr[k] = byte'(f.word[k / BITS][k % BITS] ? -value : value);
  end
  for (int n = 0; n < f.cfg.L / 4 + f.cfg.L / 8; n++) begin
    int k = $urandom_range(f.cfg.L - 1) * BITS + $urandom_range(2 * f.cfg.Z - 1);
    f.llr[k] = n < f.cfg.L / 4 ? -f.llr[k] : 8'sd0;
  end
endfunction

function automatic void test_es_random(int rounds);
  longint skipped_all = 0;
  for (int n = 0; n < rounds; n++) begin
    int        rows = n % 3 == 2 ? 3 - R_BUILD : R_BUILD;
    bench      b    = new(0, rows);
    dmg_cfg    set  = new(rows);
    dmg_engine offline = new();
    sent_frame f;
    byte       heard[];
    byte       post[];
    bit [31:0] value;
    string     name;

    set.draw(64, 16, 40);
    set.ES = n % 4 == 3 ? 0 : 1;
    name   = $sformatf("ES random %0d, %s", n, set.describe());
    b.reset();
    b.apply(set);
    b.run_bus();
    f = b.send(set, b.cycle + 2, 0);
    mild_noise(f);
    b.run_quiet();
    check_frame(b, f, name, 0);

    f.heard_values(heard);
    void'(dmg_engine::decode_frame(set, heard, post, D, offline));
    check_es_counts(b, 0, offline.issued_count, offline.skipped_count, name);
    check(offline.issued_count + offline.skipped_count == set.W * set.I * set.L,
          $sformatf("%s: %0d issued and %0d skipped of W I L", name, offline.issued_count, offline.skipped_count));
    if (set.ES == 0) check(offline.skipped_count == 0, $sformatf("%s: ES = 0 skips", name));
    value = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
    check(value == offline.skipped_count, $sformatf("%s: CNT_SKIP %0d", name, value));
    skipped_all += offline.skipped_count;
    check_bench(b, name);
    $display("%s: %0d of %0d issues skipped", name, offline.skipped_count, set.W * set.I * set.L);
  end
  check(skipped_all > 0, "ES random: some issue was skipped");
endfunction
