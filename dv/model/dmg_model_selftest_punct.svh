// =============================================================================
// dmg_model_selftest_punct.svh : puncturing cases of the model self-test
// =============================================================================

// -----------------------------------------------------------------------------
// Masks, fit rule and beat maps, worked out by hand
// -----------------------------------------------------------------------------
// Family masks for Q = 1 to 4, member 0 to 4, PM[0] to PM[3]
typedef int family_t[4][5][4];

function automatic void punct_family();
  // Member m punctures m Q pairs of rounds 0, 1, ..., phases 0, 2, 1, 3
  family_t masks = '{
      '{'{0, 0, 0, 0}, '{2, 0, 0, 0}, '{2, 0, 2, 0}, '{2, 1, 2, 0}, '{2, 1, 2, 1}},
      '{'{0, 0, 0, 0}, '{2, 0, 2, 0}, '{2, 1, 2, 1}, '{'h0A, 1, 'h0A, 1}, '{'h0A, 5, 'h0A, 5}},
      '{'{0, 0, 0, 0}, '{2, 1, 2, 0}, '{'h0A, 1, 'h0A, 1}, '{'h2A, 5, 'h0A, 5}, '{'h2A, 'h15, 'h2A, 'h15}},
      '{'{0, 0, 0, 0}, '{2, 1, 2, 1}, '{'h0A, 5, 'h0A, 5}, '{'h2A, 'h15, 'h2A, 'h15}, '{'hAA, 'h55, 'hAA, 'h55}}
  };
  int smallest[5][4] = '{'{8, 8, 12, 16}, '{8, 8, 12, 15}, '{8, 8, 11, 14}, '{8, 8, 10, 13}, '{8, 8, 9, 12}};
  dmg_cfg set = new();
  for (int q = 1; q <= 4; q++)
    for (int member = 0; member <= 4; member++) begin
      set.Z = q * M / 4;
      set.set_family(member);
      check(set.PM == masks[q-1][member],
            $sformatf("family member %0d at Q = %0d: %02h %02h %02h %02h", member, q, set.PM[0], set.PM[1], set.PM[2],
                      set.PM[3]));
      check(set.smallest_p() == smallest[member][q-1],
            $sformatf("smallest P %0d of member %0d at Q = %0d", set.smallest_p(), member, q));
    end
endfunction

// One APPLY code case: masks at a given Z and P, W = 4 and I = 1 fit every P
function automatic void punct_code(int q, int p, int pm[4], int code, string what);
  dmg_cfg set = new();
  set.W  = 4;
  set.I  = 1;
  set.Z  = q * M / 4;
  set.P  = p;
  set.PM = pm;
  foreach (set.shift[e, j, c]) set.shift[e][j][c] = set.shift[e][j][c] % set.Z;
  check(set.code() == code, $sformatf("%s: code %0d, %s", what, set.code(), set.describe()));
  check(set.fits() == (code == CODE_OK || code == CODE_PUNCT_ALL),
        $sformatf("%s: fits() %0d, %s", what, set.fits(), set.describe()));
endfunction

function automatic void punct_codes();
  // Q = 4 with two beats sent a phase: 3Q binds, 3Q - 1 = 11 refused
  punct_code(4, 11, '{'hFC, 'h3F, 'hF3, 'hCF}, CODE_FIT_BEATS, "P = 3Q - 1, n_max = 2");
  punct_code(4, 12, '{'hFC, 'h3F, 'hF3, 'hCF}, CODE_OK, "P = 3Q, n_max = 2");

  // Member 1 at Q = 4 sends seven: 2Q + n_max - 1 = 14 refused
  punct_code(4, 14, '{2, 1, 2, 1}, CODE_FIT_BEATS, "P = 2Q + n_max - 1, member 1");
  punct_code(4, 15, '{2, 1, 2, 1}, CODE_OK, "P = 2Q + n_max, member 1");

  // Q = 3, member 4: both terms are 9
  punct_code(3, 8, '{'h2A, 'h15, 'h2A, 'h15}, CODE_FIT_BEATS, "Q = 3, member 4, P = 8");
  punct_code(3, 9, '{'h2A, 'h15, 'h2A, 'h15}, CODE_OK, "Q = 3, member 4, P = 9");

  // Without masks the rule is 4Q <= P
  punct_code(4, 15, '{0, 0, 0, 0}, CODE_FIT_BEATS, "no masks, P = 4Q - 1");
  punct_code(2, 8, '{0, 0, 0, 0}, CODE_OK, "no masks, Q = 2, P = 8");

  // A phase with every parity beat punctured, in each phase
  for (int q = 0; q < 4; q++) begin
    int pm[4] = '{0, 0, 0, 0};
    pm[q] = 'hFF;
    punct_code(4, 16, pm, CODE_PUNCT_ALL, $sformatf("all-ones PM[%0d]", q));
  end
  punct_code(2, 8, '{0, 'h0F, 0, 0}, CODE_PUNCT_ALL, "PM[1] = 0x0F at Q = 2");
  punct_code(1, 8, '{0, 0, 0, 'h03}, CODE_PUNCT_ALL, "PM[3] = 0x03 at Q = 1");

  // Bits at and above 2Q are ignored: 0xF0 at Q = 2 punctures nothing
  punct_code(2, 8, '{'hF0, 'hF0, 'hF0, 'hF0}, CODE_OK, "PM = 0xF0 at Q = 2");
  punct_code(1, 8, '{'hFE, 'hFD, 'hFC, 'hFE}, CODE_OK, "PM[2] = 0xFC at Q = 1 sends both");
  punct_code(1, 8, '{'hFE, 'hFD, 'hFD, 'hFE}, CODE_OK, "one parity beat a phase at Q = 1");

  // First failure wins: a short P and an all-parity phase report FIT_BEATS,
  // and a shift at Z reports SHIFT_RANGE ahead of both
  punct_code(4, 14, '{'hFF, 0, 0, 0}, CODE_FIT_BEATS, "short P ahead of PUNCT_ALL");
  begin
    dmg_cfg set = new();
    set.W        = 4;
    set.I        = 1;
    set.P        = 14;
    set.PM       = '{'hFF, 0, 0, 0};
    set.shift[0][0][0] = M;
    check(set.code() == CODE_SHIFT_RANGE, $sformatf("SHIFT_RANGE ahead of the beat rules: code %0d", set.code()));
  end
endfunction

function automatic void punct_maps();
  dmg_cfg set = new();
  int     even[8] = '{0, 2, 4, 6, -1, -1, -1, -1};
  int     odd[8] = '{1, 3, 5, 7, -1, -1, -1, -1};
  int     single[4] = '{0, 3, 5, 7};
  set.L  = 20;
  set.PM = '{'hAA, 'h55, 'hAA, 'h55};
  for (int i = 0; i < 8; i++) begin
    check(set.nth_sent(4, i) == even[i] && set.nth_sent(9, i) == odd[i],
          $sformatf("0xAA and 0x55: parity cycle %0d carries %0d and %0d", i, set.nth_sent(4, i), set.nth_sent(9, i)));
    check(set.parity_sent(2, i) == (i % 2 == 0) && set.parity_sent(3, i) == (i % 2 == 1),
          $sformatf("0xAA and 0x55: parity beat %0d sent", i));
  end
  check(set.n_sent(0) == 4 && set.n_max() == 4 && set.slot_beats(1) == 12, "0xAA and 0x55 send four parity beats");

  // Information beats keep cycles 0 to 2Q-1, parity beat 2r at cycle 8 + r
  for (int k = 0; k < 16; k++) begin
    int want = k < 8 ? k : k < 12 ? 8 + 2 * (k - 8) : -1;
    check(set.beat_at(0, k) == want, $sformatf("0xAA: cycle %0d carries beat %0d", k, set.beat_at(0, k)));
  end
  check(set.beat_cycle(1, 9) == 8 && set.beat_cycle(1, 8) == -1 && set.beat_cycle(1, 15) == 11,
        "0x55: beat cycles of parity beats 1, 0 and 7");

  // Tail position L - 1 = 19, phase 3: parity only, from cycle 2Q
  check(set.beat_at(19, 0) == -1 && set.beat_at(19, 8) == 9 && set.beat_at(19, 11) == 15 && set.beat_at(19, 12) == -1,
        "tail position of phase 3 carries parity beats 1 to 7 at cycles 8 to 11");

  // One parity beat a phase, each a different beat
  set.PM = '{'hFE, 'hF7, 'hDF, 'h7F};
  for (int q = 0; q < 4; q++)
    check(set.n_sent(q + 4) == 1 && set.nth_sent(q + 4, 0) == single[q] && set.nth_sent(q + 4, 1) == -1 &&
          set.beat_at(q, 8) == 8 + single[q] && set.beat_at(q, 9) == -1,
          $sformatf("one parity beat in phase %0d: beat %0d at cycle 8", q, set.nth_sent(q + 4, 0)));
  check(set.n_max() == 1 && set.smallest_p() == 12, $sformatf("one beat a phase: smallest P %0d", set.smallest_p()));

  // Masks are compared by equals and kept by copy
  begin
    dmg_cfg other = set.copy();
    check(other.equals(set) && other.PM == set.PM, "copy keeps the masks");
    other.PM[2] ^= 'h80;
    check(!other.equals(set), "equals sees every mask bit");
    other.set_reset();
    check(other.PM.or() == 0, "reset masks are 0");
  end
endfunction

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
function automatic void punct_registers();
  bench b = new();
  b.reset();
  check(b.access_now(0, ADDR_CFG_PM) == 0 && b.access_now(0, ADDR_DEC_ACTIVE_PM) == 0, "masks read 0 after reset");
  void'(b.access_now(1, ADDR_CFG_PM, 32'h55AA_F001));
  check(b.access_now(0, ADDR_CFG_PM) == 32'h55AA_F001, "CFG_PM keeps every bit");
  check(b.model.shadow.PM[0] == 'h01 && b.model.shadow.PM[1] == 'hF0 && b.model.shadow.PM[2] == 'hAA &&
        b.model.shadow.PM[3] == 'h55, "CFG_PM byte q is PM[q]");
  void'(b.access_now(1, ADDR_DEC_ACTIVE_PM, 1));
  check(b.model.exp_pslverr == 1, "write to DEC_ACTIVE_PM errors");
  void'(b.access_now(1, ADDR_ENC_ACTIVE_PM, 1));
  check(b.model.exp_pslverr == 1, "write to ENC_ACTIVE_PM errors");
  check(b.access_now(0, ADDR_ENC_ACTIVE_PM) == 0 && !b.model.exp_pslverr, "ENC_ACTIVE_PM reads 0 in variant B");
endfunction

// -----------------------------------------------------------------------------
// Decoding through the cycle model
// -----------------------------------------------------------------------------
// A noiseless frame with its masks: every sent decision right and no
// corrected bit, where a count that took in the punctured bits entering as 0
// would count those of value 1
function automatic void punct_decode(int q, int member, bit variant_a, int p_extra = 0);
  bench      b   = new(variant_a);
  dmg_cfg    set = new();
  sent_frame f;
  string     name;
  int        ones = 0;
  set.Z = q * M / 4;
  set.set_family(member);
  set.W = 4;
  set.I = 1;
  set.L = 17 + $urandom_range(6);
  set.T = 1 + $urandom_range(T_MAX - 1);
  foreach (set.shift[e, j, c]) set.shift[e][j][c] = $urandom_range(set.Z - 1);
  set.P = set.smallest_p() + p_extra;
  name  = $sformatf("punctured noiseless, Q = %0d, member %0d, variant %s", q, member, variant_a ? "A" : "B");
  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 3, 0);
  b.run_quiet();
  check_frame(b, f, name, 1);
  for (int t = 0; t < set.L; t++)
    for (int bit_index = set.Z; bit_index < 2 * set.Z; bit_index++)
      ones += code_check::punctured(set, t, bit_index) && f.word[t][bit_index];
  check(member == 0 || ones > 0, $sformatf("%s: %0d punctured bits of value 1", name, ones));
  b.read(ADDR_COUNTERS + 4 * CNT_CORRECTED);
  b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
  b.read(ADDR_DEC_ACTIVE_PM);
  b.run_bus();
  check(b.reads[0] == 0, $sformatf("%s: CNT_CORRECTED %0d", name, b.reads[0]));
  check(b.reads[1] == 0, $sformatf("%s: CNT_CADENCE %0d", name, b.reads[1]));
  check(b.reads[2] == {8'(set.PM[3]), 8'(set.PM[2]), 8'(set.PM[1]), 8'(set.PM[0])},
        $sformatf("%s: DEC_ACTIVE_PM %h", name, b.reads[2]));
  check_bench(b, name);
endfunction

// A noisy frame: the offline decoder given the full channel values matches the
// one given them with the punctured beats at 0 and no masks
function automatic void punct_offline();
  dmg_cfg    set = new();
  dmg_cfg    plain;
  sent_frame f;
  byte       heard[];
  byte       with_masks[];
  byte       without[];
  int        differ = 0;
  set.draw(32, 16, 24, 4);
  set.set_family(4);
  set.P = max_int(set.P, 16);
  plain = set.copy();
  plain.PM = '{0, 0, 0, 0};
  f = new(set, 0);
  f.fill(1);
  f.heard_values(heard);
  check(dmg_engine::decode_frame(set, f.llr, with_masks) == CODE_OK, $sformatf("offline decode, %s", set.describe()));
  check(dmg_engine::decode_frame(plain, heard, without) == CODE_OK, "offline decode without masks");
  foreach (with_masks[k]) differ += with_masks[k] != without[k];
  check(differ == 0, $sformatf("punctured values enter as 0: %0d posteriors differ, %s", differ, set.describe()));
  differ = 0;
  foreach (heard[k]) differ += heard[k] != f.llr[k];
  check(differ > 0, "the frame holds nonzero values on punctured beats");
endfunction

// A beat in the cycle after the last sent beat is a cadence error
function automatic void punct_cadence();
  bench      b   = new();
  dmg_cfg    set = new();
  sent_frame f;
  string     name = "punctured cadence";
  set.draw(32, 16, 20, 4);
  set.set_family(4);
  set.P = max_int(set.P, 13);
  check(set.code() == CODE_OK, $sformatf("%s: %s fits", name, set.describe()));
  b.reset();
  b.apply(set);
  b.run_bus();
  f = b.send(set, b.cycle + 3, 1);
  f.faults.push_back('{5, 2 * set.Q() + set.n_sent(5), FAULT_EXTRA});
  b.run_quiet();
  check_frame(b, f, name, 0);
  b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
  b.run_bus();
  check(b.reads[0] == 1, $sformatf("%s: CNT_CADENCE %0d", name, b.reads[0]));
  check_bench(b, name);
endfunction

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------
// Coded output of a punctured set: the sent beats against the offline
// encoder, and the full word of every slot against H
function automatic void punct_encoder(int q, int member);
  enc_bench  b   = new(0);
  dmg_cfg    set = new();
  enc_plan   plan;
  column_t   used[];
  position_t offline[];
  int        wrong = 0;
  string     name;
  set.Z = q * M / 4;
  set.set_family(member);
  set.W = 4;
  set.I = 1;
  set.L = 17 + $urandom_range(4);
  foreach (set.shift[e, j, c]) set.shift[e][j][c] = $urandom_range(set.Z - 1);
  set.P = set.smallest_p();
  name  = $sformatf("punctured encoder, Q = %0d, member %0d, %s", q, member, set.describe());
  b.reset();
  b.apply_enc(set);
  b.run_bus();
  plan = b.add(set, 1);
  plan.random_info();
  b.run_out();
  check_enc_bench(b, name);
  check(plan.beats_seen == plan.beats_due(), $sformatf("%s: %0d of %0d coded beats", name, plan.beats_seen,
                                                        plan.beats_due()));
  plan.used_info(used);
  dmg_code::encode(plan.cfg, used, offline);
  check(dmg_code::is_codeword(plan.cfg, offline), $sformatf("%s: offline word fails H c = 0", name));
  for (int t = 0; t < set.L; t++)
    for (int bit_index = 0; bit_index < 2 * set.Z; bit_index++)
      if (!code_check::punctured(set, t, bit_index) && plan.seen[t][bit_index] != offline[t][bit_index]) wrong++;
  check(wrong == 0, $sformatf("%s: %0d sent bits differ from the offline encoder", name, wrong));
endfunction

function automatic void test_puncturing();
  punct_family();
  punct_codes();
  punct_maps();
  punct_registers();
  punct_offline();
  punct_cadence();
  for (int q = 1; q <= 4; q++) begin
    punct_decode(q, 4, 0);
    punct_decode(q, 1 + q % 4, 1, q % 2);
    punct_encoder(q, 4);
  end
  punct_encoder(4, 1);
endfunction
