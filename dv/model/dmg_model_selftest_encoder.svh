// =============================================================================
// dmg_model_selftest_encoder.svh : encoder cases of the model self-test
// =============================================================================

// -----------------------------------------------------------------------------
// One frame of information and what came out of it
// -----------------------------------------------------------------------------
class enc_plan;
  dmg_cfg    cfg;
  bit        new_set;
  column_t   info[];
  int        early_position = -1;
  int        early_beat;
  int        extra_beats = -1;
  int        late_position = -1;
  int        late_beat;
  int        late_offset = -1;

  longint    accepted[][INFO_BEATS];
  longint    sof = -1;
  position_t seen[];
  int        beats_seen;
  int        faults;

  function new(dmg_cfg cfg, bit new_set);
    this.cfg     = cfg.copy();
    this.new_set = new_set;
    info         = new[code_check::info_count(cfg)];
    accepted     = new[code_check::info_count(cfg)];
    seen         = new[cfg.L];
    foreach (seen[t]) seen[t] = '0;
    foreach (accepted[p, b]) accepted[p][b] = -1;
  endfunction

  function void random_info();
    foreach (info[p])
      for (int b = 0; b < M; b += 32) info[p][b +: 32] = $urandom;
  endfunction

  // One bit walks across the information of the frame
  function void walking_one(int offset);
    foreach (info[p]) begin
      info[p] = '0;
      info[p][(p + offset) % cfg.Z] = 1;
    end
  endfunction

  // Information beats of a position, Q
  function int info_beats();
    return cfg.Q();
  endfunction

  function bit ends_early(int p, int b);
    return early_position >= 0 && (p > early_position || (p == early_position && b > early_beat));
  endfunction

  // Cycle P-2 of the slot two before the position's own. Every beat of
  // position 0 is present at the frame start, which is all the bench needs of
  // it, and the slot before the first one may run at another P.
  function longint cutoff(int p);
    if (p == 0) return sof - 1;
    return sof + longint'(p - 1) * cfg.P - 2;
  endfunction

  // Information the encoder must use: beats accepted by their cutoff, the
  // rest zero
  function void used_info(output column_t used[]);
    used = new[info.size()];
    foreach (used[p]) begin
      used[p] = '0;
      for (int b = 0; b < info_beats(); b++)
        if (accepted[p][b] >= 0 && accepted[p][b] <= cutoff(p))
          used[p][b * INFO_LANES +: INFO_LANES] = info[p][b * INFO_LANES +: INFO_LANES];
    end
  endfunction

  // Missing at the cutoff: neither taken nor zero filled by an earlier TLAST
  function int late_beats();
    int count = 0;
    foreach (accepted[p, b]) begin
      bit taken  = accepted[p][b] >= 0 && accepted[p][b] <= cutoff(p);
      bit filled = ends_early(p, b) && accepted[early_position][early_beat] >= 0 &&
                   accepted[early_position][early_beat] <= cutoff(p);
      if (b < info_beats() && !taken && !filled) count++;
    end
    return count;
  endfunction

  function int last_errors();
    return (early_position >= 0) + (extra_beats >= 0);
  endfunction

  function int beats_due();
    int count = 0;
    for (int t = 0; t < cfg.L; t++) begin
      int sent[$];
      code_check::sent_beats(cfg, t, sent);
      count += sent.size() + (t < code_check::info_count(cfg) ? 2 * cfg.Q() : 0);
    end
    return count;
  endfunction

  function int beats_accepted();
    int count = 0;
    foreach (accepted[p, b]) count += accepted[p][b] >= 0;
    return count;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Information source, APB and coded output around one variant A model
// -----------------------------------------------------------------------------
class enc_bench;
  dmg_model  model;
  enc_plan   plans[$];
  int        source;
  int        position;
  int        beat;
  int        extra;
  bit        valid;
  int        pause_percent;
  int        collect;
  bus_op_t   ops[$];
  bit        bus_access;
  bit [31:0] reads[$];
  longint    cycle;
  longint    release_cycle;
  int        faults;
  string     first_fault;
  bit        ready_seen[$];

  function new(int pause_percent = 30);
    model              = new(1);
    this.pause_percent = pause_percent;
    cycle              = 0;
    faults             = 0;
    first_fault        = "";
  endfunction

  function void fault(string what);
    if (faults == 0) first_fault = what;
    faults++;
  endfunction

  function void reset(int cycles = 2);
    repeat (cycles) begin
      model.tick(0, 0, '0, '0, 0, 0, 0, 0, '0, '0, '0, 1, '1, 1);
      if (model.exp_coded_valid) fault($sformatf("cycle %0d: coded beat in reset", cycle));
      cycle++;
    end
    release_cycle = cycle;
    source        = plans.size();
    collect       = plans.size();
    position      = 0;
    beat          = 0;
    extra         = 0;
    valid         = 0;
    if (!model.exp_info_ready) fault("TREADY low in the first cycle after reset");
  endfunction

  function enc_plan add(dmg_cfg cfg, bit new_set);
    enc_plan plan = new(cfg, new_set);
    plan.random_info();
    plans.push_back(plan);
    return plan;
  endfunction

  function void write(int addr, bit [31:0] data);
    ops.push_back('{1, 12'(addr), data});
  endfunction

  function void read(int addr);
    ops.push_back('{0, 12'(addr), 0});
  endfunction

  function void apply_enc(dmg_cfg cfg);
    write(ADDR_CFG_W, cfg.W);
    write(ADDR_CFG_I, cfg.I);
    write(ADDR_CFG_P, cfg.P);
    write(ADDR_CFG_L, cfg.L);
    write(ADDR_CFG_T, cfg.T);
    write(ADDR_CFG_J, cfg.J);
    write(ADDR_CFG_Z, cfg.Z);
    if (cfg.PM.or() != 0) write(ADDR_CFG_PM, {8'(cfg.PM[3]), 8'(cfg.PM[2]), 8'(cfg.PM[1]), 8'(cfg.PM[0])});
    for (int n = 0; n < 32; n++) write(ADDR_TABLE + 4 * n, cfg.entry(n));
    write(ADDR_COMMAND, 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Source: TVALID held until TREADY, random pauses between beats
  // ---------------------------------------------------------------------------
  // A late beat waits past its cutoff, or with late_offset until exactly
  // that many cycles after it
  function bit held_back(enc_plan plan);
    if (extra > 0 || plan.late_position != position || plan.late_beat != beat) return 0;
    if (plan.late_offset >= 0) return plan.sof < 0 || cycle < plan.cutoff(position) + plan.late_offset;
    return plan.sof < 0 || cycle <= plan.cutoff(position);
  endfunction

  function void source_beat(output bit drive, output bit [INFO_LANES-1:0] data, output bit last);
    enc_plan plan;
    drive = 0;
    data  = '0;
    last  = 0;
    if (source >= plans.size()) return;
    plan = plans[source];
    if (!valid) begin
      if (held_back(plan) || $urandom_range(99) < pause_percent) return;
      valid = 1;
    end
    drive = 1;
    if (extra > 0) begin
      data = INFO_LANES'({$urandom, $urandom});
      last = extra == 1;
      return;
    end
    data = plan.info[position][beat * INFO_LANES +: INFO_LANES];
    last = (plan.early_position == position && plan.early_beat == beat) ||
           (plan.extra_beats < 0 && position == plan.cfg.L - plan.cfg.J && beat == plan.info_beats() - 1);
  endfunction

  function void source_accepted();
    enc_plan plan = plans[source];
    valid = 0;
    if (extra > 0) begin
      extra--;
      if (extra == 0) next_frame();
      return;
    end
    plan.accepted[position][beat] = cycle;
    if (plan.early_position == position && plan.early_beat == beat) begin
      next_frame();
      return;
    end
    if (position == plan.cfg.L - plan.cfg.J && beat == plan.info_beats() - 1) begin
      if (plan.extra_beats > 0) extra = plan.extra_beats;
      else next_frame();
      return;
    end
    beat++;
    if (beat == plan.info_beats()) begin
      beat = 0;
      position++;
    end
  endfunction

  function void next_frame();
    source++;
    position = 0;
    beat     = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  function void step();
    bit                  ready = model.exp_info_ready;
    bit                  drive;
    bit [INFO_LANES-1:0] data;
    bit                  last;
    bit                  psel    = 0;
    bit                  penable = 0;
    bit                  pwrite  = 0;
    bit [11:0]           paddr   = '0;
    bit [31:0]           pwdata  = '0;

    source_beat(drive, data, last);
    if (ops.size() > 0) begin
      psel    = 1;
      penable = bus_access;
      pwrite  = ops[0].write;
      paddr   = ops[0].addr;
      pwdata  = ops[0].data;
    end
    ready_seen.push_back(ready);

    model.tick(1, 0, '0, '0, 0, psel, penable, pwrite, paddr, pwdata, 4'hF, drive, data, last);
    if (drive && ready) source_accepted();

    if (psel && penable) begin
      if (!ops[0].write) reads.push_back(model.exp_prdata);
      void'(ops.pop_front());
      bus_access = 0;
    end else if (psel) bus_access = 1;

    cycle++;
    observe();
  endfunction

  // Coded beat of the cycle that starts now, placed from the frame's own start
  function void observe();
    enc_plan plan;
    longint  relative;
    int      t;
    int      k;
    int      sent[$];
    int      beat;
    if (!model.exp_coded_valid) return;
    if (model.exp_coded_user[0]) begin
      if (collect >= plans.size()) begin
        fault($sformatf("cycle %0d: start of a frame nobody sent", cycle));
        return;
      end
      plan     = plans[collect++];
      plan.sof = cycle;
      if (model.exp_coded_user[1] != plan.new_set)
        fault($sformatf("cycle %0d: new-set bit %0d", cycle, model.exp_coded_user[1]));
    end
    if (collect == 0) begin
      fault($sformatf("cycle %0d: coded beat before any start of frame", cycle));
      return;
    end
    plan     = plans[collect - 1];
    relative = cycle - plan.sof;
    t        = int'(relative / plan.cfg.P);
    k        = int'(relative % plan.cfg.P);
    if (t < plan.cfg.L) code_check::sent_beats(plan.cfg, t, sent);
    if (t >= plan.cfg.L || k >= 2 * plan.cfg.Q() + sent.size() || (t > plan.cfg.L - plan.cfg.J && k < 2 * plan.cfg.Q())) begin
      fault($sformatf("cycle %0d: coded beat off the cadence, position %0d beat %0d", cycle, t, k));
      return;
    end
    if (model.exp_coded_user[1] && !model.exp_coded_user[0]) fault($sformatf("cycle %0d: new-set bit alone", cycle));
    if (model.exp_coded_last != (t == plan.cfg.L - 1 && k == 2 * plan.cfg.Q() + sent.size() - 1))
      fault($sformatf("cycle %0d: TLAST %0d on position %0d beat %0d", cycle, model.exp_coded_last, t, k));

    // Punctured beats are never seen, so seen holds the sent beats alone
    beat = k < 2 * plan.cfg.Q() ? k : 2 * plan.cfg.Q() + sent[k - 2 * plan.cfg.Q()];
    plan.seen[t][beat * LANES +: LANES] = model.exp_coded_data;
    plan.beats_seen++;
  endfunction

  function void run_until(longint limit);
    while (cycle < limit) step();
  endfunction

  function void run_bus();
    while (ops.size() > 0) step();
  endfunction

  // Every planned frame out, then the last slot of the grid
  function void run_out(longint limit = 200_000);
    while (cycle < limit && (collect < plans.size() || plans[plans.size() - 1].beats_seen <
                             plans[plans.size() - 1].beats_due()))
      step();
    run_until(cycle + 300);
    run_bus();
    if (cycle >= limit) fault("frames still due at the cycle limit");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Checks of one coded frame
// -----------------------------------------------------------------------------
function automatic void check_coded(enc_plan plan, string name);
  column_t   used[];
  position_t offline[];
  string     what = $sformatf("%s, %s", name, plan.cfg.describe());
  plan.used_info(used);
  dmg_code::encode(plan.cfg, used, offline);
  check(plan.beats_seen == plan.beats_due(), $sformatf("%s: %0d of %0d coded beats", what, plan.beats_seen,
                                                        plan.beats_due()));
  check(dmg_code::is_codeword(plan.cfg, plan.seen), $sformatf("%s: coded frame fails H c = 0", what));
  check(code_check::is_codeword(plan.cfg, plan.seen), $sformatf("%s: coded frame fails the column checks", what));
  check(plan.seen == offline, $sformatf("%s: coded frame differs from the offline encoder", what));
endfunction

function automatic void check_enc_bench(enc_bench b, string name);
  check(b.faults == 0, $sformatf("%s: %0d coded faults, first: %s", name, b.faults, b.first_fault));
endfunction

function automatic dmg_cfg enc_set(int period, int p_most = 40, int l_most = 40);
  dmg_cfg set = new();
  set.draw(p_most, 16, l_most);
  set.T = period;
  return set;
endfunction

// W[3:0] in bits 3:0 and W[4] in bit 11
function automatic bit [31:0] active_fields(dmg_cfg set);
  return 32'(set.W % 16) | 32'(set.I) << 4 | 32'(set.T) << 8 | 32'(set.W / 16) << 11 | 32'(set.J) << 12 |
         32'(set.P) << 16;
endfunction

// -----------------------------------------------------------------------------
// Cases
// -----------------------------------------------------------------------------
// T = 1 to 4 through APPLY_ENC, random and walking-one information with pauses
function automatic void test_encoder_sets();
  enc_bench b = new(35);
  dmg_cfg   sets[4];
  enc_plan  plan;
  int       first_read;
  b.reset();
  b.read(ADDR_ENC_ACTIVE);
  b.read(ADDR_STATUS);
  b.run_bus();
  check(b.reads[0] == active_fields(b.model.enc_applied) && b.reads[0][10:8] == 3'(SHIPPED_T) && b.reads[0][14:12] == 4,
        $sformatf("ENC_ACTIVE after reset %h", b.reads[0]));
  check(b.reads[1][7:4] == 4'(CODE_NONE) && !b.reads[1][9], $sformatf("STATUS after reset %h", b.reads[1]));

  foreach (sets[k]) begin
    sets[k]   = enc_set(k + 1);
    sets[k].J = 3 + k % 2;
    b.apply_enc(sets[k]);
    b.read(ADDR_STATUS);
    b.run_bus();
    check(b.reads[b.reads.size() - 1][7:4] == 0 && b.reads[b.reads.size() - 1][9],
          $sformatf("ENC_CODE 0 and ENC_PENDING after APPLY_ENC, STATUS %h", b.reads[b.reads.size() - 1]));
    plan = b.add(sets[k], 1);
    plan = b.add(sets[k], 0);
    plan.walking_one(k);
    b.run_out();
    first_read = b.reads.size();
    b.read(ADDR_ENC_ACTIVE);
    b.read(ADDR_ENC_ACTIVE_L);
    b.read(ADDR_STATUS);
    b.run_bus();
    check(b.reads[first_read] == active_fields(sets[k]) && b.reads[first_read + 1] == (sets[k].L | sets[k].Z << 16),
          $sformatf("ENC_ACTIVE %h and ENC_ACTIVE_L %0d for %s", b.reads[first_read], b.reads[first_read + 1],
                    sets[k].describe()));
    check(!b.reads[first_read + 2][9], "ENC_PENDING cleared by the take");
  end
  foreach (b.plans[n]) check_coded(b.plans[n], $sformatf("set frame %0d", n));
  check_enc_bench(b, "encoder sets");
endfunction

// First frame after reset in slot L_R + G = 64 + 19 = 83; TREADY low after eight
// stored beats and while a frame waits for its start
function automatic void test_encoder_start();
  enc_bench b = new(0);
  dmg_cfg   set = new();
  dmg_cfg   other;
  enc_plan  first;
  enc_plan  second;
  enc_plan  third;
  int       low_at = -1;
  b.reset();
  first  = b.add(set, 0);
  second = b.add(set, 0);
  b.run_until(b.release_cycle + 40);
  for (int n = 0; n < 40 && low_at < 0; n++)
    if (!b.ready_seen[b.ready_seen.size() - 40 + n]) low_at = n;
  check(low_at == 8, $sformatf("TREADY low from cycle %0d after reset, the ninth cycle expected", low_at));
  b.run_out();
  check(first.sof == b.release_cycle + longint'(83 * 16),
        $sformatf("first frame starts %0d cycles after reset, 1328 expected", first.sof - b.release_cycle));
  check(second.sof == first.sof + longint'(64 * 16), "second frame back to back");

  // A P change waits G = 19 empty slots at the old P, slot s + 63 + 20 or
  // later for a second frame in slot s. The source here is idle between the
  // frames, so only the bound holds; test_encoder_gap checks it exactly.
  other = set.copy();
  other.P = 20;
  other.I = 1;
  b.apply_enc(other);
  b.run_bus();
  third = b.add(other, 1);
  b.run_out();
  check(third.sof >= second.sof + longint'(83 * 16),
        $sformatf("frame with a new P starts %0d cycles after the previous frame", third.sof - second.sof));
  check((third.sof - b.release_cycle) % 16 == 0, "new P starts on the old grid");
  foreach (b.plans[n]) check_coded(b.plans[n], $sformatf("start frame %0d", n));
  check_enc_bench(b, "encoder start");
endfunction

// A frame waiting behind one of another W or P starts exactly G + 1 = 20
// slots after the other's last position: slot 83 + 63 + 20 = 166 after reset
function automatic void test_encoder_gap(bit change_w);
  enc_bench b   = new(0);
  dmg_cfg   set = new();
  dmg_cfg   other;
  enc_plan  first;
  enc_plan  second;
  string    name = change_w ? "W change" : "P change";
  b.reset();
  first = b.add(set, 0);
  while (first.accepted[0][0] < 0) b.step();
  other = set.copy();
  if (change_w) other.W = 5;
  else begin
    other.P = 20;
    other.I = 1;
  end
  check(other.code() == CODE_OK, $sformatf("%s: %s fits", name, other.describe()));
  b.apply_enc(other);
  b.run_bus();
  second = b.add(other, 1);
  b.run_out();
  check(first.sof == b.release_cycle + longint'(83 * 16),
        $sformatf("%s: first frame starts %0d cycles after reset, 1328 expected", name, first.sof - b.release_cycle));
  check(second.sof == b.release_cycle + longint'(166 * 16),
        $sformatf("%s: second frame starts %0d cycles after reset, 2656 expected", name,
                  second.sof - b.release_cycle));
  foreach (b.plans[n]) check_coded(b.plans[n], $sformatf("%s frame %0d", name, n));
  check_enc_bench(b, name);
endfunction

// ENC_ACTIVE of an R = 2 encoder after a frame of W = 16, I = 2, P = 16, T = 3,
// J = 4: W[3:0] = 0, W[4] in bit 11, so 0x00104B20
function automatic void test_encoder_wide_window();
  enc_bench b   = new(0);
  dmg_cfg   set = new(2);
  enc_plan  plan;
  int       first_read;
  b.model = new(1, 2);
  set.W   = 16;
  set.T   = 3;
  b.reset();
  b.apply_enc(set);
  b.run_bus();
  plan = b.add(set, 1);
  b.run_out();
  first_read = b.reads.size();
  b.read(ADDR_ENC_ACTIVE);
  b.read(ADDR_STATUS);
  b.run_bus();
  check(b.reads[first_read] == 32'h0010_4B20, $sformatf("ENC_ACTIVE %h for %s", b.reads[first_read], set.describe()));
  check(b.reads[first_read + 1][7:4] == 4'(CODE_OK), $sformatf("ENC_CODE of W = 16, STATUS %h", b.reads[first_read + 1]));
  check_coded(plan, "W = 16 frame");
  check_enc_bench(b, "encoder W = 16");
endfunction

// Late beat, early TLAST and missing TLAST, counted and zero filled
function automatic void test_encoder_errors();
  enc_bench b   = new(20);
  dmg_cfg   set = enc_set(pick_period(), 32, 32);
  enc_plan  late;
  enc_plan  early;
  enc_plan  missing;
  enc_plan  clean;
  int       late_due;
  int       last_due;
  b.reset();
  b.apply_enc(set);
  b.run_bus();
  late  = b.add(set, 1);
  late.late_position = 2 + $urandom_range(set.L - set.J - 2);
  late.late_beat     = $urandom_range(set.Q() - 1);
  early = b.add(set, 0);
  early.early_position = 1 + $urandom_range(set.L - set.J - 2);
  early.early_beat     = $urandom_range(set.Q() - 1);
  missing = b.add(set, 0);
  missing.extra_beats = 1 + $urandom_range(9);
  clean = b.add(set, 0);
  b.write(ADDR_IRQ_STATUS, 32'h3F);
  b.run_out();

  late_due = 0;
  last_due = 0;
  foreach (b.plans[n]) begin
    late_due += b.plans[n].late_beats();
    last_due += b.plans[n].last_errors();
  end
  b.read(ADDR_COUNTERS + 4 * CNT_ENC_LATE);
  b.read(ADDR_COUNTERS + 4 * CNT_ENC_LAST);
  b.read(ADDR_IRQ_STATUS);
  b.run_bus();
  check(late_due > 0, "the held beat came after its cutoff");
  check(b.reads[0] == late_due, $sformatf("CNT_ENC_LATE %0d, %0d late beats", b.reads[0], late_due));
  check(b.reads[1] == last_due && last_due == 2, $sformatf("CNT_ENC_LAST %0d, %0d errors", b.reads[1], last_due));
  check(b.reads[2][IRQ_ENC_ERR], $sformatf("IRQ_STATUS %h without ENC_ERR", b.reads[2]));
  foreach (b.plans[n]) check_coded(b.plans[n], $sformatf("error frame %0d", n));
  check_enc_bench(b, "encoder errors");
endfunction

function automatic int pick_period();
  return 1 + $urandom_range(T_MAX - 1);
endfunction

// ENC_EN = 0 holds the input at the frame boundary and a frame in progress
// is sent in full; a reset empties the buffer and ends the frame in progress
function automatic void test_encoder_enable_reset();
  enc_bench b   = new(10);
  dmg_cfg   set = new();
  enc_plan  held;
  enc_plan  after;
  int       low = 0;
  b.reset();
  b.write(ADDR_CTRL, 32'h1);
  b.run_bus();
  held = b.add(set, 0);
  b.run_until(b.cycle + 200);
  for (int n = b.ready_seen.size() - 190; n < b.ready_seen.size(); n++) low += !b.ready_seen[n];
  check(low == 190 && held.accepted[0][0] < 0, $sformatf("ENC_EN = 0: TREADY low in %0d of 190 cycles", low));
  b.write(ADDR_CTRL, 32'h3);
  b.run_out();
  check(held.accepted[0][0] >= 0, "ENC_EN = 1 releases the input");
  check_coded(held, "after ENC_EN");

  // Reset with a frame in progress: nothing of it comes out
  b.pause_percent = 0;
  after = b.add(set, 0);
  while (after.accepted[0][1] < 0) b.step();
  b.plans.pop_back();
  b.reset(3);
  after = b.add(set, 0);
  b.run_out();
  check(after.sof == b.release_cycle + longint'(83 * 16),
        $sformatf("first frame after reset starts %0d cycles after it", after.sof - b.release_cycle));
  check_coded(after, "after reset");
  check_enc_bench(b, "encoder enable and reset");
endfunction

// Frames of J = 4 and J = 3 back to back, each set applied while the frame
// before it is coded; then TLAST at the place of the other protograph
function automatic void test_encoder_protographs();
  enc_bench b = new(15);
  dmg_cfg   sets[5];
  enc_plan  plans[$];
  int       first_read;
  int       last_due = 0;
  string    name;

  foreach (sets[n]) begin
    sets[n] = enc_set(pick_period(), 32, 40);
    sets[n].J = (n % 2 == 0) ? 4 : 3;
    if (n > 0) share_grid(sets[n], sets[0]);
  end

  b.reset();
  b.apply_enc(sets[0]);
  b.run_bus();
  foreach (sets[n]) begin
    enc_plan plan = b.add(sets[n], 1);
    plans.push_back(plan);
    if (n == 3) begin
      plan.early_position = sets[n].L - 4;
      plan.early_beat     = sets[n].Q() - 1;
    end
    if (n == 4) plan.extra_beats = sets[n].Q();
    last_due += plan.last_errors();
    while (plan.accepted[0][0] < 0) b.step();
    if (n + 1 < $size(sets)) begin
      b.apply_enc(sets[n + 1]);
      b.run_bus();
    end
  end
  b.run_out();

  b.read(ADDR_COUNTERS + 4 * CNT_ENC_LATE);
  b.read(ADDR_COUNTERS + 4 * CNT_ENC_LAST);
  b.read(ADDR_ENC_ACTIVE);
  b.run_bus();
  check(b.reads[0] == 0, $sformatf("protograph frames: CNT_ENC_LATE %0d", b.reads[0]));
  check(b.reads[1] == last_due && last_due == 2, $sformatf("protograph frames: CNT_ENC_LAST %0d, %0d errors",
                                                          b.reads[1], last_due));
  check(b.reads[2] == active_fields(sets[$size(sets) - 1]), $sformatf("protograph frames: ENC_ACTIVE %h",
                                                                       b.reads[2]));

  foreach (plans[n]) begin
    enc_plan plan = plans[n];
    name = $sformatf("protograph frame %0d", n);
    check_coded(plan, name);
    if (n > 0)
      check(plan.sof == plans[n - 1].sof + longint'(plans[n - 1].cfg.L * plans[n - 1].cfg.P),
            $sformatf("%s starts %0d cycles after the frame before it", name, plan.sof - plans[n - 1].sof));

    // Information bits over the 2ZL bits of the frame against the rate (L-J+1)/(2L)
    if (plan.last_errors() == 0)
      check(longint'(plan.beats_accepted() * INFO_LANES) * (2 * plan.cfg.L) ==
            longint'(plan.cfg.L - plan.cfg.J + 1) * (plan.cfg.L * 2 * plan.cfg.Z),
            $sformatf("%s: %0d information beats for %s", name, plan.beats_accepted(), plan.cfg.describe()));
  end
  check_enc_bench(b, "encoder protographs");
endfunction

// P = 8 at Q = 1 and 2, frames of both sizes back to back; a beat taken in
// the cycle of its cutoff is used, and one taken a cycle later is late
function automatic void test_encoder_small_period();
  enc_bench b = new(0);
  dmg_cfg   sets[2];
  enc_plan  plans[4];
  int       first_read;
  b.reset();
  foreach (sets[q]) begin
    sets[q] = small_set(4, 1, 8, 20 + $urandom_range(8), q + 1);
    sets[q].J = 4 - q;
    foreach (sets[q].shift[e, j, c]) sets[q].shift[e][j][c] = $urandom_range(sets[q].Z - 1);
  end
  b.apply_enc(sets[0]);
  b.run_bus();
  // The held beat is the last of its position, so the beats after it belong
  // to the next cutoff. Each set is applied once the frame before it has
  // taken its own.
  foreach (plans[n]) begin
    plans[n] = b.add(sets[n % 2], 1);
    plans[n].late_position = 2 + $urandom_range(sets[n % 2].L - sets[n % 2].J - 2);
    plans[n].late_beat     = sets[n % 2].Q() - 1;
    plans[n].late_offset   = n / 2;
    while (plans[n].accepted[0][0] < 0) b.step();
    if (n + 1 < $size(plans)) begin
      b.apply_enc(sets[(n + 1) % 2]);
      b.run_bus();
    end
  end
  b.write(ADDR_IRQ_STATUS, 32'h3F);
  b.run_out();

  first_read = b.reads.size();
  b.read(ADDR_COUNTERS + 4 * CNT_ENC_LATE);
  b.read(ADDR_ENC_ACTIVE_L);
  b.run_bus();
  check(plans[0].late_beats() == 0 && plans[1].late_beats() == 0,
        "P = 8: beats taken in their cutoff cycle are present");
  check(plans[2].late_beats() == 1 && plans[3].late_beats() == 1,
        "P = 8: beats taken one cycle after their cutoff are late");
  check(b.reads[first_read] == 2, $sformatf("P = 8: CNT_ENC_LATE %0d, 2 expected", b.reads[first_read]));
  check(b.reads[first_read + 1] == (sets[1].L | sets[1].Z << 16),
        $sformatf("P = 8: ENC_ACTIVE_L %h", b.reads[first_read + 1]));
  foreach (plans[n]) begin
    check_coded(plans[n], $sformatf("P = 8 frame %0d", n));
    if (n > 0)
      check(plans[n].sof == plans[n - 1].sof + longint'(plans[n - 1].cfg.L * 8),
            $sformatf("P = 8 frame %0d starts %0d cycles after the frame before it", n,
                      plans[n].sof - plans[n - 1].sof));
    check(plans[n].accepted[plans[n].late_position][plans[n].late_beat] ==
          plans[n].cutoff(plans[n].late_position) + n / 2,
          $sformatf("P = 8 frame %0d: held beat taken %0d cycles after its cutoff", n,
                    plans[n].accepted[plans[n].late_position][plans[n].late_beat] -
                    plans[n].cutoff(plans[n].late_position)));
  end
  check_enc_bench(b, "encoder at P = 8");
endfunction
