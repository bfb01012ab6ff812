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

// Events of one kind on one row block, -1 for any row block
function automatic int count_row_events(bench b, dmg_es_kind_e kind, int row);
  int count = 0;
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == kind && (row < 0 || item.row == row)) count++;
  end
  return count;
endfunction

// Skips of a row block in slots first to last, as offsets from cycle A of
// the slot that issued them
function automatic string skip_offsets(bench b, int row, int first, int last);
  string text = "";
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind != ES_SKIP || item.row != row || item.slot < first || item.slot > last) continue;
    text = {text, $sformatf(" %0d@%0d", item.slot, item.cycle - slot_cycle(b, item.slot, 0))};
  end
  return text;
endfunction

// Events of one kind as "row@slot+offset", offsets from cycle A of the slot
// of the cycle given
function automatic string event_places(bench b, dmg_es_kind_e kind);
  string text = "";
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    longint      from = item.cycle - b.model.origin - A;
    int          slot = int'(from / longint'(b.model.applied.P));
    if (item.kind != kind) continue;
    text = {text, $sformatf(" %0d@%0d+%0d", item.row, slot, from - longint'(slot * b.model.applied.P))};
  end
  return text;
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
  check(b.reads[2] == 32'h0000_0107, $sformatf("%s: VERSION %h", name, b.reads[2]));

  void'(b.access_now(1, ADDR_CFG_ES, 32'hFFFF_FFFF));
  check(b.access_now(0, ADDR_CFG_ES) == 1, "CFG_ES holds bit 0 alone");
  b.model.tick(1, 0, '0, '0, 0, 1, 1, 1, 12'(ADDR_CFG_ES), 32'h0, 4'b1110, 0, '0, 0);
  b.cycle++;
  check(b.access_now(0, ADDR_CFG_ES) == 1, "CFG_ES kept by a write without byte 0");
  void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_SKIP, 0));
  check(b.model.exp_pslverr == 0, "CNT_SKIP takes a clearing write");
  void'(b.access_now(1, ADDR_CFG_ES, 0));
  check(b.access_now(0, ADDR_CFG_ES) == 0, "CFG_ES cleared");

  // The reset set with ES = 1 on a noise-free frame of L = 64. At R = 2 it
  // skips 13 L + 1 = 833 (test_es_noise_free). At R = 1 (N = S = 8) the
  // first visit of row block v at offset 7 refuses v-3 and v-2 at offsets 12
  // and 13, these refuse v-5, v-4 and v-3 at offsets 1 to 3 of the next
  // slot, and those v-6 and v-5 at offsets 8 and 9, where the chain ends.
  // Summed over v = 0 to 63, 64 + 123 + 180 + 117 = 484 of 1024 issue.
  set.ES = 1;
  b.apply(set);
  b.run_bus();
  check(b.access_now(0, ADDR_DEC_ACTIVE) == (32'h0010_4028 | 32'(SHIPPED_T) << 8), "DEC_ACTIVE before the take");
  f = b.send(set, b.cycle + 3, 0);
  b.run_until(f.start + 1);
  value = b.access_now(0, ADDR_DEC_ACTIVE);
  check(value == (32'h0010_4028 | 32'(SHIPPED_T) << 8), $sformatf("%s: DEC_ACTIVE %h one cycle after the start", name,
                                                                  value));
  value = b.access_now(0, ADDR_DEC_ACTIVE);
  check(value == (32'h0010_C028 | 32'(SHIPPED_T) << 8), $sformatf("%s: DEC_ACTIVE %h two cycles after the start",
                                                                  name, value));
  b.run_quiet();
  check_frame(b, f, {name, ", reset set"}, 1);
  value = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value == (R_BUILD == 2 ? 833 : 540), $sformatf("%s: CNT_SKIP %0d at the reset set", name, value));
  check_es_counts(b, 0, R_BUILD == 2 ? 191 : 484, R_BUILD == 2 ? 833 : 540, name);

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

// Lands the issue made at cycle now and returns its flags, {flip, zero}
function automatic bit [1:0] land_flags(dmg_engine engine, longint now, output int tag);
  bit [1:0] flags;
  engine.land(now + D);
  tag = -1;
  if (engine.landed_tag.size() != 1) return 2'b11;
  tag      = engine.landed_tag.pop_front();
  flags[1] = engine.landed_flip.pop_front();
  flags[0] = engine.landed_zero.pop_front();
  return flags;
endfunction

// Cases, each lane alike:
//   L7: min1 0, min2 3, idx e0, signs 0, so r_old is +3 on e0 and 0 elsewhere.
//       Reads e0 +1, e1 +1, the rest +20: q is -2 on e0 (sign 1) and +1 on e1,
//       so min1 1 at e1, min2 2, parity 1. e0 gets 0 - 3 and becomes -2, e1
//       gets -1 - 0 and becomes 0, the rest get 0. The read is satisfied, and
//       the write-back flips e0 and writes 0 to e1. The new state is min1 0,
//       min2 1, idx e1, signs 0xFE. A second issue reads e0 -2 and e1 0, so
//       its read is unsatisfied, and it writes the same values again (r_old
//       -1 on e1 and 0 elsewhere, q -2 and +1 again), the 0 of e1 included.
//   L8: first visit, e5 0 and the rest +20: min1 0 at e5, e5 gets +19, the
//       rest get 0. No sign changes and no 0 written, but the read is
//       unsatisfied.
//   L13, odd parity: first visit, e3 -20, the rest +20: min1 = min2 = 20, e3
//       gets +19 (-1), the rest -19 (+1). Unsatisfied, nothing changed.
//   L13, zero write: first visit, e0 +19, e1 -20, the rest +20: min1 19 at
//       e0, min2 20, parity 1. e0 gets -19 and becomes 0, e1 +18 (-2), the
//       rest -18 (2). Unsatisfied, no sign changed, a 0 written.
//   Flip: first visit, e6 -5, the rest +20: e6 gets +19 (14), the rest -4
//       (16). Unsatisfied, and a sign changed.
function automatic void test_es_engine();
  dmg_engine engine;
  int        tag;
  bit [1:0]  flags;
  int        after_l7[EDGES]   = '{-2, 0, 20, 20, 20, 20, 20, 20};
  int        after_l8[EDGES]   = '{20, 20, 20, 20, 20, 19, 20, 20};
  int        after_odd[EDGES]  = '{1, 1, 1, -1, 1, 1, 1, 1};
  int        after_zero[EDGES] = '{0, -2, 2, 2, 2, 2, 2, 2};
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
  flags = land_flags(engine, 10, tag);
  check(flags == 2'b11 && tag == 7, $sformatf("L7: flip and zero %b with tag %0d, 11 with tag 7", flags, tag));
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
  flags = land_flags(engine, 15, tag);
  check(flags == 2'b01 && tag == 8 && edges_hold(engine, after_l7),
        $sformatf("L7: the next issue flips nothing and writes the 0 again, flags %b", flags));

  // L8
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 5, 0);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied && engine.read_zero, "L8: a posterior of 0 leaves the read unsatisfied");
  flags = land_flags(engine, 0, tag);
  check(flags == 2'b00 && edges_hold(engine, after_l8), $sformatf("L8: e5 becomes 19 (%0d) with flags %b",
                                                                 engine.lam[2 * BITS + M], flags));

  // L13, odd parity
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 3, -20);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied && !engine.read_zero, "L13: odd read parity is unsatisfied");
  flags = land_flags(engine, 0, tag);
  check(flags == 2'b00 && edges_hold(engine, after_odd),
        $sformatf("L13: odd read parity, every value moves by 19 and keeps its sign, flags %b", flags));

  // L13, zero write
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 0, 19);
  fill_edge(engine, 1, -20);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied && !engine.read_zero, "L13: zero write case reads odd parity");
  flags = land_flags(engine, 0, tag);
  check(flags == 2'b01 && edges_hold(engine, after_zero),
        $sformatf("L13: e0 +19 becomes 0 (%0d), changed by the 0 alone, flags %b", engine.lam[0], flags));

  // Flip
  engine = new();
  fill_all(engine, 20);
  fill_edge(engine, 6, -5);
  engine.land(0);
  stage_eight(engine);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(!engine.read_satisfied, "a negative edge among positive ones is unsatisfied");
  flags = land_flags(engine, 0, tag);
  check(flags == 2'b10 && edges_hold(engine, after_flip), "e6 -5 becomes +14 and raises the flip alone");

  // Z = M/2: bits 2Z and above hold 0 and -9, never read, written or compared
  engine = new();
  fill_all(engine, 20, M / 2);
  for (int p = 0; p < DL; p++)
    for (int b = M; b < BITS; b++) engine.lam[p * BITS + b] = byte'(b % 2 ? -9 : 0);
  engine.land(0);
  stage_eight(engine, M / 2);
  engine.tag = 0;
  engine.issue(0, 0, 1);
  check(engine.read_satisfied && !engine.read_zero, "Z = M/2: lanes above Z do not count");
  flags = land_flags(engine, 0, tag);
  check(flags == 2'b00 && edges_hold(engine, after_wide, M / 2), "Z = M/2: every lane below Z gets +19");
  state_ok = 1;
  for (int p = 0; p < DL; p++)
    for (int b = M; b < BITS; b++)
      if (engine.lam[p * BITS + b] != byte'(b % 2 ? -9 : 0)) state_ok = 0;
  check(state_ok, "Z = M/2: bits 2Z and above are left alone");

  // Pinned column: +127 reads as sign 0 and is never written. The other edge
  // gets +30, the sign of +127, so -20 becomes +10 and flips.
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
    flags = land_flags(engine, 0, tag);
    check(flags == {sign, 1'b0} && position_holds(engine, 0, 127) && position_holds(engine, 1, sign ? 10 : 50),
          $sformatf("pinned +127 with %0d: the other edge gets +30 and the flags are %b", sign ? -20 : 20, flags));
  end
endfunction

// -----------------------------------------------------------------------------
// Flags of a pair (Codec Specification, sections 6.4 and 12.1)
// -----------------------------------------------------------------------------
// A on processor 0 (x, y) and B on processor 1 (y, v), first visits at cycle
// 10, as in the pair write-back cases. Magnitudes saturate at 31 in q, so an
// edge of 40 sends 30.
//   x -40, y 10, v 40: A gives x +9 and y -30, B gives y +30 and v +9. y goes
//   to -20 after A's delta alone but ends at 10, so no flag is raised.
//   x -40, y 10, v -40: B gives y -30 and v +9, y ends at -50, and both flip
//   flags are raised because both write y.
//   x -5, y 40, v 40: A gives x +30 (25) and y -4, B gives +30 to both, so y
//   is 66 and v 70. A's flip alone is raised.
//   x -40, y 10, v 21: B gives y +20 and v +9, so y ends at 10 - 30 + 20 = 0.
//   No sign changes, and both zero flags are raised.
// Columns are x, y and v before, x, y and v after, flip A, flip B, zero A
// and zero B.
function automatic void test_es_pair_flags();
  int cases[4][10] = '{
    '{-40, 10,  40, -31,  10,  49, 0, 0, 0, 0},
    '{-40, 10, -40, -31, -50, -31, 1, 1, 0, 0},
    '{ -5, 40,  40,  25,  66,  70, 1, 0, 0, 0},
    '{-40, 10,  21, -31,   0,  30, 0, 0, 1, 1}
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
      check(engine.landed_flip[0] == cases[k][6] && engine.landed_flip[1] == cases[k][7] &&
            engine.landed_zero[0] == cases[k][8] && engine.landed_zero[1] == cases[k][9],
            $sformatf("%s: flips %0d %0d and zeros %0d %0d, %0d %0d and %0d %0d expected", name,
                      engine.landed_flip[0], engine.landed_flip[1], engine.landed_zero[0], engine.landed_zero[1],
                      cases[k][6], cases[k][7], cases[k][8], cases[k][9]));
  end
endfunction

// -----------------------------------------------------------------------------
// Settled bits alone (Codec Specification, sections 12.2 and 12.3)
// -----------------------------------------------------------------------------
// W = 8 and P = 16 with the grid from cycle 0, so cycle k is in slot k / 16
// and slot 10 (cycles 160 to 175) holds row blocks 2 to 9.
localparam int SETTLE_W = 8;
localparam int SETTLE_P = 16;

function automatic void settle_run(dmg_settle settle, longint first, longint last);
  for (longint k = first; k <= last; k++) settle.resolve(k, int'(k / SETTLE_P), SETTLE_W);
endfunction

function automatic void settle_visit(dmg_settle settle, longint at, int row, bit unsatisfied, bit flip = 0,
                                     bit zero = 0);
  int tag = settle.next_tag;
  settle.add_visit(at, row, 0, unsatisfied);
  settle.landed(tag, flip, zero);
endfunction

// Notes of one kind as "row/other/visit/flip zero", in order
function automatic string settle_notes(dmg_settle settle, dmg_es_kind_e kind);
  string text = "";
  foreach (settle.notes[n])
    if (settle.notes[n].kind == kind)
      text = {text, $sformatf(" %0d/%0d/%0d/%0d%0d@%0d", settle.notes[n].row, settle.notes[n].other,
                              settle.notes[n].visit, settle.notes[n].flip, settle.notes[n].zero,
                              settle.notes[n].cycle)};
  return text;
endfunction

function automatic void test_es_settle_rules();
  dmg_settle settle;
  string     text;
  int        outcome[4];

  // L11: a clean visit gains at c + F although a later visit is in flight
  settle = new();
  settle_visit(settle, 162, 5, 0);
  settle_visit(settle, 164, 5, 0);
  settle_run(settle, 160, 167);
  check(!settle.is_set(5), "settle: no gain before c + F");
  settle_run(settle, 168, 170);
  text = settle_notes(settle, ES_GAIN);
  check(settle.is_set(5) && text == " 5/5/162/00@168", $sformatf("settle, L11: gains%s, 5/5/162 at 168 expected", text));

  // Rule 1 on an unsatisfied read with nothing changed (L13)
  settle = new();
  settle_visit(settle, 160, 5, 0);
  settle_visit(settle, 160, 6, 0);
  settle_visit(settle, 161, 7, 1);
  settle_run(settle, 160, 166);
  check(settle.is_set(5) && settle.is_set(6), "settle: rows 5 and 6 gain at 166");
  settle_run(settle, 167, 167);
  text = settle_notes(settle, ES_LOST_READ);
  check(settle.settled_count() == 0 && text == " 5/7/161/00@167 6/7/161/00@167",
        $sformatf("settle, L13: losses%s, rows 5 and 6 to row 7 at 167 expected", text));

  // Rule 1 on a changed flag with a satisfied read, by a flip (L7) and by a 0
  // alone (L13)
  for (int zero = 0; zero < 2; zero++) begin
    settle = new();
    settle_visit(settle, 160, 5, 0);
    settle_visit(settle, 161, 8, 0, !zero, zero);
    settle_run(settle, 160, 167);
    text = settle_notes(settle, ES_LOST_CHANGED);
    check(!settle.is_set(5) && text == (zero ? " 5/8/161/01@167" : " 5/8/161/10@167"),
          $sformatf("settle, %s: losses%s", zero ? "L13 zero write" : "L7 flip", text));
    check(settle_notes(settle, ES_LOST_READ) == "", "settle: a satisfied read is no read loss");
  end

  // Rule 2: a neighbour's disturbance known after c_v blocks the gain, one
  // known at c_v does not, and one of a row block four away never does
  settle = new();
  settle_visit(settle, 160, 8, 1);
  settle_visit(settle, 162, 5, 0);
  settle_visit(settle, 162, 4, 0);
  settle_visit(settle, 166, 6, 0);
  settle_run(settle, 160, 172);
  text = settle_notes(settle, ES_GAIN);
  check(!settle.is_set(5) && settle.is_set(4) && settle.is_set(6) && !settle.is_set(8) &&
        text == " 4/4/162/00@168 6/6/166/00@172", $sformatf("settle, rule 2: gains%s", text));

  // Rule 1 wins over rule 2 in the same cycle
  settle = new();
  settle_visit(settle, 150, 4, 0);
  settle_visit(settle, 160, 4, 0);
  settle_visit(settle, 160, 3, 1);
  settle_run(settle, 150, 165);
  check(settle.is_set(4), "settle: row 4 set before the shared cycle");
  settle.notes.delete();
  settle_run(settle, 166, 166);
  check(!settle.is_set(4) && settle_notes(settle, ES_GAIN) == "" &&
        settle_notes(settle, ES_LOST_READ) == " 4/3/160/00@166",
        $sformatf("settle: same-cycle loss%s and gain%s", settle_notes(settle, ES_LOST_READ),
                  settle_notes(settle, ES_GAIN)));

  // L12: flags of row block 2 (index 0 in slot 10), issued at 172, are known
  // at 178 in slot 11 and dropped. They clear nothing and do not block the
  // gain of row block 4.
  settle = new();
  settle_visit(settle, 160, 3, 0);
  settle_visit(settle, 160, 5, 0);
  settle_visit(settle, 172, 2, 1);
  settle_visit(settle, 175, 4, 0);
  settle_run(settle, 160, 181);
  text = settle_notes(settle, ES_FLAGS_DROPPED);
  check(text == " 2/-1/172/00@178" && settle.is_set(3) && settle.is_set(4) && settle.is_set(5) &&
        !settle.is_set(10) && settle_notes(settle, ES_LOST_READ) == "",
        $sformatf("settle, L12: dropped%s, rows 3 to 5 set", text));

  // Pending term: refused for a neighbour's visit at c - 6 or c - 5, not at
  // c - 4 or c - 7, not for a row block four away, not with ES = 0 or the bit
  // clear, and a neighbour that has left the window still counts
  settle = new();
  settle_visit(settle, 140, 5, 0);
  settle_run(settle, 140, 165);
  settle_visit(settle, 166, 6, 0);
  settle_visit(settle, 166, 9, 0);
  settle_run(settle, 166, 169);
  outcome[0] = settle.decide(170, 5, 1, 0);
  settle_run(settle, 170, 170);
  outcome[1] = settle.decide(171, 5, 1, 1);
  settle_run(settle, 171, 171);
  outcome[2] = settle.decide(172, 5, 1, 0);
  settle_run(settle, 172, 172);
  outcome[3] = settle.decide(173, 5, 1, 0);
  check(outcome[0] == 1 && outcome[1] == 2 && outcome[2] == 2 && outcome[3] == 1, $sformatf("settle, L10: outcomes %p at 170 to 173, 1 2 2 1 expected", outcome));
  text = settle_notes(settle, ES_REFUSED);
  check(text == " 5/6/166/00@171 5/6/166/00@172", $sformatf("settle, L10: refusals%s", text));
  check(settle.decide(173, 5, 0, 0) == 0 && settle.decide(173, 7, 1, 0) == 0, "settle: ES = 0 or a clear bit issues");

  settle = new();
  settle_visit(settle, 150, 5, 0);
  settle_run(settle, 150, 171);
  settle_visit(settle, 172, 2, 0);
  settle_run(settle, 172, 176);
  check(settle.decide(177, 5, 1, 0) == 2 && settle.decide(178, 5, 1, 0) == 2,
        "settle, L10: a neighbour that left the window still refuses");

  // Clear
  settle.clear_bits();
  check(settle.settled_count() == 0 && !settle.is_set(5), "settle: clear_bits clears every bit");
endfunction

// -----------------------------------------------------------------------------
// Noise-free frames at the reset set (Codec Specification, section 12.4)
// -----------------------------------------------------------------------------
// W = 8, I = 2, P = 16, R = 2: N = 4, S = 5, and a codeword at full strength,
// so no visit disturbs. Row block b runs both issues of slot b+1 (index 7,
// offsets 3 and 8, its bit is gained at offset 9). In slot b+2 (index 6) the
// pass-0 issue at offset 3 is skipped, and the pass-1 issue at offset 8 is
// refused by its pair partner b+1, whose first visit at offset 3 is visible
// with its flags not yet known (L10). Every later issue is skipped, so 13 of
// 16 for every row block but the last, which has no partner and skips 14. With
// L = 24 that is 313 skipped and 71 issued, 23 refusals and 24 gains.
function automatic void test_es_noise_free();
  bench            b   = new(0, 2);
  dmg_cfg          set = es_set(2, 8, 2, 16, 24);
  sent_frame       f;
  bit [R_MOST-1:0] issued[16];
  bit [R_MOST-1:0] skipped[16];
  int              wrong_rows = 0;
  int              wrong_refusals = 0;
  int              wrong_gains = 0;
  string           first;
  string           name = "ES noise-free, reset set";

  foreach (issued[k]) begin
    issued[k]  = k == 3 ? 2'b10 : k == 8 ? 2'b11 : 2'b00;
    skipped[k] = k == 3 ? 2'b01 : k == 4 || k >= 8 ? 2'b00 : 2'b11;
  end
  b.reset();
  b.apply(set);
  b.run_bus();
  b.log_steps = 1;
  f = b.send(set, b.cycle + 2, 0);
  b.run_quiet();

  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 71, 313, name);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 313, $sformatf("%s: CNT_SKIP", name));
  for (int row = 0; row < set.L; row++)
    if (count_row_events(b, ES_SKIP, row) != (row == set.L - 1 ? 14 : 13)) wrong_rows++;
  check(wrong_rows == 0, $sformatf("%s: %0d row blocks without 13 skips (14 for the last)", name, wrong_rows));

  // Slot 12 holds row blocks 4 to 11, the newest at index 7
  check(step_faults(b, 12, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));

  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_REFUSED)
      if (item.processor != 0 || item.other != item.row + 1 || item.slot != item.row + 2 || item.pass != 1 ||
          item.cycle != slot_cycle(b, item.row + 2, 8) ||
          item.visit != slot_cycle(b, item.row + 2, 3))
        wrong_refusals++;
    if (item.kind == ES_GAIN)
      if (item.cycle != slot_cycle(b, item.row + 1, 9) || item.visit != slot_cycle(b, item.row + 1, 3)) wrong_gains++;
  end
  check(count_events(b, ES_REFUSED) == 23 && wrong_refusals == 0,
        $sformatf("%s, L10: %0d refusals, %0d misplaced:%s", name, count_events(b, ES_REFUSED), wrong_refusals,
                  event_places(b, ES_REFUSED)));
  check(count_events(b, ES_GAIN) == 24 && wrong_gains == 0,
        $sformatf("%s: %0d gains, %0d misplaced", name, count_events(b, ES_GAIN), wrong_gains));
  check(count_events(b, ES_LOST_READ) + count_events(b, ES_LOST_CHANGED) + count_events(b, ES_FLAGS_DROPPED) +
        count_events(b, ES_ZERO_READ) == 0, $sformatf("%s: nothing lost or dropped", name));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// W = 16, I = 2 at R = 2
// -----------------------------------------------------------------------------
// P = 16, N = S = 8, L = 20, a codeword at full strength. The first visit of
// row block b at index 15 (offset 7, processor 1) is known at offset 13, so
// its pass-1 issue at offset 15 is skipped already. A visit at offset x
// refuses only issues at x + 5 and x + 6, which hold indices 8 to 11 here,
// four or more away from index 15, so nothing is refused. Every row block is
// issued once and skipped 31 times: 20 issued, all on processor 1, and 620
// skipped.
//
// Slot 18 skips both processors at every offset but 7, where index 15 issues.
// Its offsets 14 and 15 fall in cycles 0 and 1 of slot 19, and offset 0 of
// slot 19 skips two more, so a CNT_SKIP cleared in cycle 2 of slot 19 reads
// 2, 4 and 6 three to five cycles after cycle 0. The skips from cycle 0 of
// slot 19 on are 4 in slot 18 and 302 in slots 19 to 36, 306 in all.
function automatic void test_es_wide();
  bench            b   = new(0, 2);
  dmg_cfg          set = es_set(2, 16, 2, 16, 20);
  sent_frame       f;
  longint          skip_at;
  bit [R_MOST-1:0] issued[16];
  bit [R_MOST-1:0] skipped[16];
  bit [31:0]       value[3];
  string           first;
  string           name = "ES, R = 2, W = 16, I = 2";

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  foreach (issued[k]) begin
    issued[k]  = k == 7 ? 2'b10 : 2'b00;
    skipped[k] = k == 7 ? 2'b01 : 2'b11;
  end

  b.reset();
  b.apply(set);
  b.run_bus();
  b.log_steps = 1;
  f = b.send(set, b.cycle + 2, 0);

  b.run_until(f.start + 1);
  skip_at = slot_cycle(b, 18, 14);
  check(skip_at == f.start + 19 * 16, $sformatf("%s: offset 14 of slot 18 is cycle 0 of slot 19", name));
  b.run_until(skip_at + 2);
  void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_SKIP, 0));
  foreach (value[k]) value[k] = b.access_now(0, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value[0] == 2 && value[1] == 4 && value[2] == 6,
        $sformatf("%s: CNT_SKIP %0d, %0d, %0d three to five cycles after cycle 0 of slot 19, 2, 4, 6 expected", name,
                  value[0], value[1], value[2]));
  b.run_quiet();

  check(step_faults(b, 18, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check(step_faults(b, 20, set.P, issued, skipped, first) == 0, $sformatf("%s: %s", name, first));
  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 20, 620, name);
  check(b.model.processor_issued[0] == 0 && b.model.processor_issued[1] == 20,
        $sformatf("%s: processors issued %0d and %0d", name, b.model.processor_issued[0], b.model.processor_issued[1]));
  value[0] = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value[0] == 306, $sformatf("%s: CNT_SKIP %0d after the clear, 306 expected", name, value[0]));
  value[0] = read_now(b, ADDR_DEC_ACTIVE);
  check(value[0] == 32'h0010_CB20, $sformatf("%s: DEC_ACTIVE %h", name, value[0]));
  check(count_events(b, ES_REFUSED) == 0 && count_events(b, ES_GAIN) == 20,
        $sformatf("%s: %0d refusals and %0d gains, 0 and 20 expected", name, count_events(b, ES_REFUSED),
                  count_events(b, ES_GAIN)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// R = 1, W = 8, I = 4
// -----------------------------------------------------------------------------
// P = 32, N = S = 8, L = 16, a codeword at full strength. Index k issues at
// offsets k, 8 + k, 16 + k and 24 + k. In slot v+1 the newest row block v has
// its first visit at offset 7. The pending term then refuses, each time a
// neighbour two or three below that visited five or six cycles before:
//   offsets 12 and 13 (v-3, v-2) after the visit at 7,
//   offsets 17, 18 and 19 (v-6, v-5, v-4) after 12 and 13,
//   offsets 24 and 25 (v-7, v-6) after 18 and 19,
// and nothing after 24 and 25. A slot issues 8 row blocks once all exist
// (v >= 7) and fewer before, 16 + 13 + 14 + 10 + 11 + 12 + 9 + 10 = 95 over
// the 16 slots with a newest row block, so 417 of 512 issues are skipped.
// The visit at offset 24 is at index 0, known at cycle 0 of the next slot,
// and dropped, 9 times. CNT_SKIP, set near its top, saturates.
function automatic void test_es_single();
  bench            b   = new(0, 1);
  dmg_cfg          set = es_set(1, 8, 4, 32, 16);
  sent_frame       f;
  bit [R_MOST-1:0] issued[32];
  bit [R_MOST-1:0] skipped[32];
  bit [31:0]       value;
  string           first;
  string           name = "ES, R = 1, W = 8, I = 4";

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  foreach (issued[k]) begin
    issued[k]  = k inside {7, 12, 13, 17, 18, 19, 24, 25} ? 2'b01 : 2'b00;
    skipped[k] = k inside {7, 12, 13, 17, 18, 19, 24, 25} ? 2'b00 : 2'b01;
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
  check_es_counts(b, 0, 95, 417, name);
  check(b.model.processor_issued[0] == 95 && b.model.processor_issued[1] == 0,
        $sformatf("%s: processors issued %0d and %0d", name, b.model.processor_issued[0], b.model.processor_issued[1]));
  value = read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP);
  check(value == 32'hFFFF_FFFF, $sformatf("%s: CNT_SKIP %h saturates", name, value));
  check(count_events(b, ES_FLAGS_DROPPED) == 9, $sformatf("%s: %0d flags dropped, 9 expected", name,
                                                         count_events(b, ES_FLAGS_DROPPED)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// L11: passes closer than F
// -----------------------------------------------------------------------------
// W = 8, I = 3, P = 16, L = 16, R = 2: S = 5, so every visit is in flight when
// the flags of the one before are known. Row block 0 visits at offsets 3 and
// 8 of slot 1 and gains its bit at offset 9 with the second visit in flight,
// so its issue at offset 13 is skipped. In slot 2 (index 6) offset 3 is
// skipped, and offsets 8 and 13 are refused by the visits of row block 1 at 3
// and 8. In slot 3 (index 5) offset 2 is refused by row block 1 at offset 13
// of slot 2, and offsets 7 and 12 are skipped. Further on the refusals feed
// each other, and only the skip count is checked to be above zero.
function automatic void test_es_close_passes();
  bench      b   = new(0, 2);
  dmg_cfg    set = es_set(2, 8, 3, 16, 16);
  sent_frame f;
  bit        gained = 0;
  string     text;
  string     name = "ES, L11, W = 8, I = 3, P = 16";

  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 2, 0);
  b.run_quiet();

  check_frame(b, f, name, 1);
  check(b.model.skipped_of(0) > 0, $sformatf("%s: %0d skipped", name, b.model.skipped_of(0)));
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == b.model.skipped_of(0), $sformatf("%s: CNT_SKIP", name));
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_GAIN && item.row == 0 && !gained) begin
      gained = 1;
      check(item.cycle == slot_cycle(b, 1, 9) && item.visit == slot_cycle(b, 1, 3),
            $sformatf("%s: row block 0 gains at cycle %0d, %0d expected", name, item.cycle, slot_cycle(b, 1, 9)));
    end
  end
  check(gained, $sformatf("%s: row block 0 gains", name));
  text = skip_offsets(b, 0, 1, 3);
  check(text == " 1@13 2@3 3@7 3@12", $sformatf("%s: skips of row block 0 in slots 1 to 3:%s", name, text));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// L8: an erased beat at W = 16, I = 2
// -----------------------------------------------------------------------------
// As test_es_wide, with beat 0 of position 15 missing, so LANES information
// bits enter as 0. Row block 15 reads them at its first visit (slot 16,
// offset 7, processor 1), an unsatisfied read, and writes them +-30. At
// offset 13 row blocks 12 to 14 lose their bits (row block 15 has none), so
// 12 and 13 run at offset 14 and 14 and 15 at offset 15. These read no 0 and
// change nothing, and regain at offsets 4 and 5 of slot 17. Their visits
// refuse neighbours five and six cycles later, and those refusals refuse in
// turn:
//   slot 17 offset 4: 9 and 10 (by 12 and 13 at slot 16 offset 14)
//   slot 17 offset 5: 11 and 12 (by 14 and 15 at slot 16 offset 15)
//   slot 17 offset 10: 6 (by 9), offset 11: 8 (by 11)
//   slot 18 offset 0: 3 (by 6), offset 1: 5 (by 8)
// That is 4 + 8 = 12 issues more than without the erasure: 32 issued, 608
// skipped, 8 refusals, and 23 gains (one for each row block and three
// regained).
function automatic void test_es_erased();
  bench      b   = new(0, 2);
  dmg_cfg    set = es_set(2, 16, 2, 16, 20);
  sent_frame f;
  int        zero_reads = 0;
  int        losses = 0;
  string     text;
  string     name = "ES, L8, erased beat at W = 16";

  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 2, 0);
  f.faults.push_back('{15, 0, FAULT_MISSING});
  b.run_quiet();

  check_frame(b, f, name, 1);
  check_es_counts(b, 0, 32, 608, name);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 608, $sformatf("%s: CNT_SKIP", name));
  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_ZERO_READ)
      zero_reads += item.row == 15 && item.processor == 1 && item.cycle == slot_cycle(b, 16, 7) ? 1 : 100;
    if (item.kind == ES_LOST_READ)
      losses += item.row inside {[12:14]} && item.other == 15 && item.cycle == slot_cycle(b, 16, 13) ? 1 : 100;
  end
  check(zero_reads == 1, $sformatf("%s: zero reads %0d, row block 15 at slot 16 offset 7", name, zero_reads));
  check(losses == 3 && count_events(b, ES_LOST_CHANGED) == 0,
        $sformatf("%s: read losses %0d, rows 12 to 14 to row 15 at slot 16 offset 13", name, losses));
  text = event_places(b, ES_REFUSED);
  check(text == " 9@17+4 10@17+4 11@17+5 12@17+5 6@17+10 8@17+11 3@18+0 5@18+1",
        $sformatf("%s: refusals%s", name, text));
  check(count_events(b, ES_GAIN) == 23, $sformatf("%s: %0d gains, 23 expected", name, count_events(b, ES_GAIN)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// L13: an unsatisfied read that changes no sign
// -----------------------------------------------------------------------------
// The reset set on a codeword at full strength, with the sign of information
// bit 0 of position 12 wrong. Row block 12 reads it first, at offset 3 of slot
// 13. In that check lane every q has magnitude 31, so min1 = min2 = 31 and
// every edge gets 30 against its own sign: the wrong -31 becomes -1, the +31
// of position 12 becomes +1, and older values stay above 0. The read is
// unsatisfied and nothing flips or reaches 0. At offset 9 row blocks 9 to 11,
// all set, lose their bits to it, and these are the first losses of the
// frame. The later course depends on the decoding, so the skips are only
// checked to be fewer than the 313 of the clean frame.
function automatic void test_es_wrong_sign();
  bench      b   = new(0, 2);
  dmg_cfg    set = es_set(2, 8, 2, 16, 24);
  sent_frame f;
  int        first_losses[$];
  string     name = "ES, L13, wrong sign at the reset set";

  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 2, 0);
  f.llr[12 * BITS] = -f.llr[12 * BITS];
  b.run_quiet();

  check_frame(b, f, name, 0);
  for (int k = 0; k < b.model.num_es_events() && first_losses.size() < 3; k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind != ES_LOST_READ && item.kind != ES_LOST_CHANGED) continue;
    first_losses.push_back(item.kind == ES_LOST_READ && item.other == 12 && !item.flip && !item.zero &&
                           item.cycle == slot_cycle(b, 13, 9) && item.visit == slot_cycle(b, 13, 3) ? item.row : -1);
  end
  check(first_losses.size() == 3 && first_losses[0] == 9 && first_losses[1] == 10 && first_losses[2] == 11,
        $sformatf("%s: first losses %p, rows 9 to 11 to the read of row block 12", name, first_losses));
  check(b.model.skipped_of(0) < 313, $sformatf("%s: %0d skipped", name, b.model.skipped_of(0)));
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == b.model.skipped_of(0), $sformatf("%s: CNT_SKIP", name));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// L12 at W = 16
// -----------------------------------------------------------------------------
// Frame X with ES = 0 (L = 16) visits on every issue, and its row block at
// index 0 visits at offset 0 (I = 1, P = 8) or 8 (I = 2, P = 16), with flags
// known at cycle 0 of the next slot, after it has left: 16 flags dropped. The
// last is that of row block 15 at cycle 0 of slot 32, in which row block 31,
// the first of frame Y (ES = 1, L = 16, 15 empty positions later), enters,
// and every first visit of Y runs.
//
// Y at I = 1, P = 8 (Z = M/2) visits its row block v first at offset 7 of
// slot v+1, which refuses v-3 at offset 5 of slot v+2, whose visit refuses
// v-6 at offset 3 of slot v+3, and that v-9 at offset 1 of slot v+4. So row
// block t of Y visits 1 + [t <= 12] + [t <= 9] + [t <= 6] times, 46 in all,
// and 210 of 256 issues are skipped. At I = 2, P = 16 Y behaves as in
// test_es_wide: 16 issued, 496 skipped.
function automatic void test_es_window_slide(int iterations);
  bench      b = new(0, 2);
  dmg_cfg    sets[2];
  sent_frame sent[2];
  int        first_skips = 0;
  int        dropped_last = 0;
  string     name = $sformatf("ES, L12, W = 16, I = %0d", iterations);

  foreach (sets[n]) begin
    sets[n]    = iterations == 1 ? small_set(16, 1, 8, 16, 2, 2) : es_set(2, 16, 2, 16, 16);
    sets[n].ES = n;
    check(sets[n].code() == CODE_OK, $sformatf("%s: %s fits", name, sets[n].describe()));
  end
  b.reset();
  b.apply(sets[0]);
  b.run_bus();
  sent[0] = b.send(sets[0], b.cycle + 2, 0);
  sent[1] = b.send(sets[1], sent[0].stop + wide(15 * sets[0].P), 0);
  b.run_until(sent[0].start + wide(2 * sets[0].P));
  b.apply(sets[1]);
  b.run_bus();
  check(b.cycle < sent[1].start, $sformatf("%s: ES set applied before frame Y", name));
  b.run_quiet();

  foreach (sent[n]) check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), 1);
  check_es_counts(b, 0, 16 * iterations * 16, 0, name);
  if (iterations == 1) check_es_counts(b, 1, 46, 210, name);
  else check_es_counts(b, 1, 16, 496, name);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == (iterations == 1 ? 210 : 496), $sformatf("%s: CNT_SKIP", name));

  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_SKIP && item.row >= 31 && item.slot == item.row + 1 && item.pass == 0) first_skips++;
    if (item.kind == ES_FLAGS_DROPPED && item.row == 15 && item.cycle == slot_cycle(b, 32, -A)) dropped_last++;
  end
  check(count_events(b, ES_FLAGS_DROPPED) == 16 && dropped_last == 1,
        $sformatf("%s: %0d flags dropped, the last of row block 15 %0d times at cycle 0 of slot 32", name,
                  count_events(b, ES_FLAGS_DROPPED), dropped_last));
  check(first_skips == 0, $sformatf("%s: %0d first visits of frame Y skipped", name, first_skips));
  check(count_row_events(b, ES_SKIP, 31) == (iterations == 1 ? 12 : 31),
        $sformatf("%s: row block 31 skipped %0d times", name, count_row_events(b, ES_SKIP, 31)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Mixed contexts in one window
// -----------------------------------------------------------------------------
// Frames A (ES = 1), B (ES = 0) and C (ES = 1) of L = 16 back to back at
// W = 16, I = 2, P = 16, codewords at full strength. B is never skipped. A
// visit refuses only row blocks two or three below it, so C, above B, is as
// alone: 16 issued, 496 skipped. B's visits refuse A's top row blocks, and
// those refusals reach further down, so A only skips fewer than 496. In slot
// 17 the step of indices 14 and 15 holds A's row block 15, skipped, and B's
// 16, issued, in both passes. In pass 1 of slot 33 B's row block 31 issues
// beside C's 32, skipped.
function automatic void test_es_mixed();
  bench            b = new(0, 2);
  dmg_cfg          sets[3];
  sent_frame       sent[$];
  int              split[$];
  bit [R_MOST-1:0] issued[16];
  bit [R_MOST-1:0] skipped[16];
  string           first;
  string           name = "ES mixed contexts";

  foreach (sets[n]) sets[n] = es_set(2, 16, 2, 16, 16, n % 2 ? 0 : 1);
  b.reset();
  b.apply(sets[0]);
  b.run_bus();
  b.log_steps = 1;
  sent.push_back(b.send(sets[0], b.cycle + 2, 0));
  for (int n = 1; n < 3; n++) begin
    sent.push_back(b.send(sets[n], sent[n - 1].stop, 0));
    b.run_until(sent[n - 1].start + wide(2 * sets[n - 1].P));
    b.apply(sets[n]);
    b.run_bus();
    check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
  end
  b.run_quiet();

  foreach (sent[n]) check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), 1);
  check(b.model.skipped_of(0) > 0 && b.model.skipped_of(0) < 496,
        $sformatf("%s: frame A skipped %0d", name, b.model.skipped_of(0)));
  check_es_counts(b, 0, 512 - b.model.skipped_of(0), b.model.skipped_of(0), name);
  check_es_counts(b, 1, 512, 0, name);
  check_es_counts(b, 2, 16, 496, name);
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == b.model.skipped_of(0) + 496, $sformatf("%s: CNT_SKIP", name));

  for (int k = 0; k < b.model.num_es_events(); k++) begin
    dmg_es_event item = b.model.get_es_event(k);
    if (item.kind == ES_SPLIT_STEP && item.slot inside {17, 33}) split.push_back(item.slot * 10 + item.pass);
  end
  check(split.size() == 3 && split[0] == 170 && split[1] == 171 && split[2] == 331,
        $sformatf("%s: split steps %p in slots 17 and 33, 170, 171 and 331 expected", name, split));

  // Slot 17, offsets 7 and 15: processor 0 skips A's 15, processor 1 issues B's 16
  foreach (issued[k]) begin
    issued[k]  = 2'b00;
    skipped[k] = 2'b00;
  end
  issued[7]   = 2'b10;
  skipped[7]  = 2'b01;
  issued[15]  = 2'b10;
  skipped[15] = 2'b01;
  check(step_faults_at(b, 17, issued, skipped, '{7, 15}, first) == 0, $sformatf("%s: %s", name, first));
  check_bench(b, name);
endfunction

// Steps of slot g at the offsets given only
function automatic int step_faults_at(bench b, int g, bit [R_MOST-1:0] issued[], bit [R_MOST-1:0] skipped[],
                                      int offsets[], output string first);
  int wrong = 0;
  first = "";
  foreach (offsets[n]) begin
    longint          at        = slot_cycle(b, g, offsets[n]);
    bit [R_MOST-1:0] got_issue = '0;
    bit [R_MOST-1:0] got_skip  = '0;
    foreach (b.step_cycle[k])
      if (b.step_cycle[k] == at) begin
        got_issue = b.step_issued[k];
        got_skip  = b.step_skipped[k];
      end
    if (got_issue != issued[offsets[n]] || got_skip != skipped[offsets[n]]) begin
      if (wrong == 0)
        first = $sformatf("slot %0d offset %0d: issued %b skipped %b, expected %b and %b", g, offsets[n], got_issue,
                          got_skip, issued[offsets[n]], skipped[offsets[n]]);
      wrong++;
    end
  end
  return wrong;
endfunction

// -----------------------------------------------------------------------------
// I = 1, the reset set and ES = 0, three empty positions apart
// -----------------------------------------------------------------------------
// Noise-free frames, so no row block has a neighbour in another frame. At
// W = 8, I = 1 a row block visits once, at index 7, and is skipped in its 7
// later slots (24 issued, 168 skipped for L = 24). The reset set with L = 20
// skips 13 L + 1 = 261 and issues 59. ES = 0 with L = 18 issues all 288.
function automatic void test_es_single_pass();
  bench      b = new(0, 2);
  dmg_cfg    sets[3];
  sent_frame sent[$];
  int        issued[3]  = '{24, 59, 288};
  int        skipped[3] = '{168, 261, 0};
  string     name = "ES with I = 1";

  sets[0] = es_set(2, 8, 1, 16, 24, 1);
  sets[1] = es_set(2, 8, 2, 16, 20, 1);
  sets[2] = es_set(2, 8, 2, 16, 18, 0);
  b.reset();
  b.apply(sets[0]);
  b.run_bus();
  sent.push_back(b.send(sets[0], b.cycle + 2, 0));
  for (int n = 1; n < 3; n++) begin
    sent.push_back(b.send(sets[n], sent[n - 1].stop + wide(3 * sets[n - 1].P), 0));
    b.run_until(sent[n - 1].start + wide(2 * sets[n - 1].P));
    b.apply(sets[n]);
    b.run_bus();
    check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
  end
  b.run_quiet();
  foreach (sent[n]) begin
    check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), 1);
    check_es_counts(b, n, issued[n], skipped[n], name);
  end
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_SKIP) == 429, $sformatf("%s: CNT_SKIP", name));
  check(count_events(b, ES_SINGLE_PASS) == 1, $sformatf("%s: %0d single-pass events", name,
                                                        count_events(b, ES_SINGLE_PASS)));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Reset and reconfiguration drop
// -----------------------------------------------------------------------------
// The reset set with ES = 1 on a noise-free frame of L = 24. At cycle 3 of
// slot 9, before the first exit capture, the window holds row blocks 1 to 8,
// and 1 to 7 hold their bits (the first visit of 8 is at cycle 5). A reset
// clears them, and the next frame (ES set applied again) skips its 313 as a
// first frame.
//
// With a set of W = 6 pending, the start of frame right after the last
// position (slot 24) is dropped. Before it row blocks 15 to 22 are set, and
// in the next cycle every bit is cleared, so all 16 issues of slot 24 visit (the
// bits return only at offsets 6 to 9, after pass 1 has issued), 13 more than
// without the drop: 84 issued and 300 skipped.
function automatic void test_es_clear();
  bench      b     = new(0, 2);
  dmg_cfg    set   = es_set(2, 8, 2, 16, 24);
  dmg_cfg    other = es_set(2, 6, 2, 16, 24);
  sent_frame f0;
  sent_frame f1;
  int        held = 0;
  string     name = "ES clear";

  // Reset
  b.reset();
  b.apply(set);
  b.run_bus();
  f0 = b.send(set, b.cycle + 2, 0);
  b.run_until(f0.start + wide(9 * set.P + 3));
  for (int row = 1; row <= 7; row++) held += b.model.settled(row);
  check(held == 7 && b.model.settled_count() == 7,
        $sformatf("%s: %0d of row blocks 1 to 7 set, %0d set in all", name, held, b.model.settled_count()));
  f0.stop    = b.cycle;
  f0.emitted = 0;
  b.reset(3);
  check(b.model.settled_count() == 0, $sformatf("%s: %0d bits set after reset", name, b.model.settled_count()));
  b.apply(set);
  b.run_bus();
  f1 = b.send(set, b.cycle + 2, 0);
  b.run_quiet();
  check_frame(b, f1, {name, ", after reset"}, 1);
  check_es_counts(b, 1, 71, 313, {name, ", after reset"});
  check_bench(b, {name, ", reset"});

  // Reconfiguration drop
  b = new(0, 2);
  b.reset();
  b.apply(set);
  b.run_bus();
  f0 = b.send(set, b.cycle + 2, 0);
  f1 = b.send(other, f0.stop, 0);
  f1.emitted = 0;
  b.run_until(f0.start + wide(3 * set.P));
  b.apply(other);
  b.run_until(f1.start);
  check(b.model.settled_count() == 8, $sformatf("%s: %0d bits set before the drop", name, b.model.settled_count()));
  b.step();
  // Row block 15 leaves at the slot start of the drop cycle
  check(b.model.settled_count() == 7 && count_events(b, ES_CLEAR_DROP) == 0,
        $sformatf("%s: %0d bits set in the drop cycle", name, b.model.settled_count()));
  b.step();
  check(b.model.settled_count() == 0 && count_events(b, ES_CLEAR_DROP) == 1,
        $sformatf("%s: %0d bits set in the cycle after the drop", name, b.model.settled_count()));
  b.run_quiet();
  check_frame(b, f0, {name, ", before the drop"}, 1);
  check_es_counts(b, 0, 84, 300, {name, ", drop"});
  check(read_now(b, ADDR_COUNTERS + 4 * CNT_RECON_DROP) == 1, $sformatf("%s: CNT_RECON_DROP", name));
  check_bench(b, {name, ", drop"});
endfunction

// -----------------------------------------------------------------------------
// Random sets against the offline decoder
// -----------------------------------------------------------------------------
// Channel values around the codeword with magnitudes 1 to 31, then one
// wrong sign for every four positions and one 0 for every eight, at random
// bits, so that row blocks settle and wake at random points at every M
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
