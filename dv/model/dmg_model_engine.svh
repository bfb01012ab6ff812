// =============================================================================
// dmg_model_engine.svh : row update, delta write-back and offline decoder
// =============================================================================

// -----------------------------------------------------------------------------
// Early-stopping events
// -----------------------------------------------------------------------------
// Flags, bits and events are formed whatever the ES of a frame, only skips
// and refusals need it
typedef enum int {
  ES_SKIP,           // an issue skipped
  ES_REFUSED,        // a skip refused by the pending term, other and visit name the neighbour's visit
  ES_GAIN,           // a settled bit gained by the visit issued at visit
  ES_LOST_READ,      // a bit lost to a visit of other whose read was unsatisfied
  ES_LOST_CHANGED,   // a bit lost to a visit of other with satisfied read and changed flag raised
  ES_FLAGS_DROPPED,  // flags of a visit known after its row block left the window
  ES_CLEAR_DROP,     // every bit cleared by a reconfiguration drop
  ES_MID_PASS_SKIP,  // first skip of a pass after an earlier step issued
  ES_SPLIT_STEP,     // one processor skips and the other issues
  ES_ZERO_READ,      // an issue read a posterior of 0
  ES_SINGLE_PASS     // a frame accepted with ES = 1 and I = 1
} dmg_es_kind_e;

localparam int ES_KINDS = 11;

// A struct, not a class, because creating an object draws on the random
// generator of the calling thread and would change the testbench's stimulus.
// Events of an issue (skip, refusal, zero read, split and mid-pass) give the
// slot whose pass issued it and the pass. Events of the bits give the slot of
// their cycle and pass -1, the row block whose bit changed in row, and the
// row block and issue cycle of the visit behind it in other and visit, with
// that visit's changed flag as flip and zero. processor is the issuing
// processor. Fields that an event does not have hold -1 (0 for flip and
// zero).
typedef struct {
  dmg_es_kind_e kind;
  longint       cycle;
  int           slot;
  int           pass;
  int           processor;
  int           frame;
  int           row;
  int           other;
  longint       visit;
  bit           flip;
  bit           zero;
} dmg_es_event;

typedef struct {
  longint cycle;
  int     row;
  int     processor;
  bit     unsatisfied;
  bit     flip;
  bit     zero;
} dmg_visit;

// -----------------------------------------------------------------------------
// Settled bits (Codec Specification, sections 12.2 and 12.3)
// -----------------------------------------------------------------------------
// Row blocks are numbered on the grid. The caller tags each visit with
// next_tag before the row update, adds it after, passes the landed flags on,
// and calls resolve once every cycle after the issues of that cycle.
class dmg_settle;
  localparam int REACH = 3;

  int          delay;
  bit          settled[int];
  dmg_visit    visits[$];
  int          first_tag;
  int          next_tag;
  longint      disturbed_cycle[$];
  int          disturbed_row[$];
  dmg_es_event notes[$];

  function new(int delay = D);
    this.delay = delay;
    clear_all();
  endfunction

  function void clear_all();
    settled.delete();
    visits.delete();
    disturbed_cycle.delete();
    disturbed_row.delete();
    first_tag = 0;
    next_tag  = 0;
  endfunction

  function void clear_bits();
    settled.delete();
  endfunction

  function bit is_set(int row);
    return settled.exists(row) && settled[row];
  endfunction

  function int settled_count();
    int count = 0;
    foreach (settled[row]) count += settled[row];
    return count;
  endfunction

  function void note(dmg_es_kind_e kind, longint now, int row, int other = -1, longint visit = -1, int processor = -1,
                     bit flip = 0, bit zero = 0);
    notes.push_back('{kind, now, -1, -1, processor, -1, row, other, visit, flip, zero});
  endfunction

  function void add_visit(longint now, int row, int processor, bit unsatisfied);
    visits.push_back('{now, row, processor, unsatisfied, 0, 0});
    next_tag++;
  endfunction

  function void landed(int tag, bit flip, bit zero);
    int n = tag - first_tag;
    if (n < 0 || n >= visits.size()) $fatal(1, "dmg_settle: flags of tag %0d landed late", tag);
    visits[n].flip = flip;
    visits[n].zero = zero;
  endfunction

  // Skip test of an issue of row at cycle now: 0 issues, 1 skips, 2 is a skip
  // refused by the pending term
  function int decide(longint now, int row, bit enabled, int processor);
    if (!enabled || !is_set(row)) return 0;
    foreach (visits[n]) begin
      int distance = visits[n].row > row ? visits[n].row - row : row - visits[n].row;
      if (distance == 0 || distance > REACH) continue;
      if (visits[n].cycle < now - F || visits[n].cycle > now - delay) continue;
      note(ES_REFUSED, now, row, visits[n].row, visits[n].cycle, processor);
      return 2;
    end
    return 1;
  endfunction

  // Flags known at cycle now, with slot the slot of that cycle. Rule 1 is
  // applied after the gains, so it wins in the same cycle.
  function void resolve(longint now, int slot, int window);
    dmg_visit known[$];
    int       row;

    while (visits.size() > 0 && visits[0].cycle + F <= now) begin
      if (visits[0].cycle + F < now) $fatal(1, "dmg_settle: flags of cycle %0d resolved late", visits[0].cycle);
      known.push_back(visits.pop_front());
      first_tag++;
    end
    while (disturbed_cycle.size() > 0 && disturbed_cycle[0] <= now - F) begin
      void'(disturbed_cycle.pop_front());
      void'(disturbed_row.pop_front());
    end
    if (settled.first(row))
      while (row < slot - window) begin
        settled.delete(row);
        if (!settled.first(row)) break;
      end

    // Flags of a row block that left the window are dropped
    for (int n = known.size() - 1; n >= 0; n--)
      if (known[n].row < slot - window || known[n].row > slot - 1) begin
        note(ES_FLAGS_DROPPED, now, known[n].row, -1, known[n].cycle, known[n].processor, known[n].flip,
             known[n].zero);
        known.delete(n);
      end

    foreach (known[n])
      if (disturbs(known[n])) begin
        disturbed_cycle.push_back(now);
        disturbed_row.push_back(known[n].row);
      end

    // Rule 2
    foreach (known[n]) begin
      bit blocked = 0;
      if (disturbs(known[n])) continue;
      foreach (disturbed_cycle[u]) begin
        int distance = disturbed_row[u] > known[n].row ? disturbed_row[u] - known[n].row
                                                        : known[n].row - disturbed_row[u];
        if (distance <= REACH && disturbed_cycle[u] > known[n].cycle) blocked = 1;
      end
      if (blocked || is_set(known[n].row)) continue;
      settled[known[n].row] = 1;
      note(ES_GAIN, now, known[n].row, known[n].row, known[n].cycle, known[n].processor);
    end

    // Rule 1
    foreach (known[n]) begin
      if (!disturbs(known[n])) continue;
      for (int r = known[n].row - REACH; r <= known[n].row + REACH; r++) begin
        if (!is_set(r)) continue;
        settled[r] = 0;
        note(known[n].unsatisfied ? ES_LOST_READ : ES_LOST_CHANGED, now, r, known[n].row, known[n].cycle,
             known[n].processor, known[n].flip, known[n].zero);
      end
    end
  endfunction

  function bit disturbs(dmg_visit visit);
    return visit.unsatisfied || visit.flip || visit.zero;
  endfunction
endclass


class dmg_engine;
  localparam int RING      = 32;

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------
  // Posteriors of one frame offline, or of the NB_MOST banks in the cycle model
  byte lam[L_MAX * BITS];
  byte min1[W_MOST * M];
  byte min2[W_MOST * M];
  byte idx[W_MOST * M];
  byte signs[W_MOST * M];
  int  delay;

  // Issue trace: cycle, processor and row block of every issue while tracing
  bit     tracing;
  longint trace_cycle[$];
  int     trace_processor[$];
  int     trace_row[$];

  // Edges of the next issue and the Z of its frame, staged by the caller
  int  z;
  bit  present[EDGES];
  bit  writable[EDGES];
  int  base[EDGES];
  int  shift[EDGES];

  // Early-stopping flags (Codec Specification, section 12.1). The caller
  // tags an issue, and every write-back that lands reports its tag, whether
  // it changed a hard decision (landed_flip) and whether it wrote a posterior
  // of 0 (landed_zero) until the caller takes them. Tags below 0 report
  // nothing.
  int  tag;
  bit  read_satisfied;
  bit  read_zero;
  int  landed_tag[$];
  bit  landed_flip[$];
  bit  landed_zero[$];

  // Issues and skips of decode_frame
  longint issued_count;
  longint skipped_count;

  // Pending write-backs, oldest at head
  longint wb_land[RING];
  bit     wb_write[RING][EDGES];
  int     wb_base[RING][EDGES];
  int     wb_shift[RING][EDGES];
  int     wb_z[RING];
  int     wb_tag[RING];
  byte    wb_delta[RING * EDGES * M];
  int     wb_head;
  int     wb_count;

  // Posteriors as they stood before the write-backs of one landing cycle,
  // valid where prior_stamp holds that cycle's group number
  byte    prior[L_MAX * BITS];
  int     prior_stamp[L_MAX * BITS];
  int     group;

  function new(int delay = D);
    this.delay = delay;
    tracing    = 0;
    tag        = -1;
    group      = 0;
    issued_count  = 0;
    skipped_count = 0;
    drop_pending();
  endfunction

  function void clear_trace();
    trace_cycle.delete();
    trace_processor.delete();
    trace_row.delete();
  endfunction

  function void drop_pending();
    wb_head  = 0;
    wb_count = 0;
    landed_tag.delete();
    landed_flip.delete();
    landed_zero.delete();
  endfunction

  function void clear_edges();
    z = M;
    foreach (present[e]) begin
      present[e]  = 0;
      writable[e] = 0;
      base[e]     = 0;
      shift[e]    = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // Applies, in issue order, every write-back visible to a read at cycle now
  function void land(longint now);
    while (wb_count > 0 && wb_land[wb_head] <= now) land_group();
  endfunction

  function void land_all();
    while (wb_count > 0) land_group();
  endfunction

  // The write-backs of one issue step land together. A posterior that both
  // row blocks of a pair update is compared once, before the first delta and
  // after the second, so a sign that the first delta flips and the second
  // flips back raises no flag, and the result counts for both.
  function void land_group();
    int first = wb_head;
    int count = 1;
    while (count < wb_count && wb_land[(first + count) % RING] == wb_land[first]) count++;

    group++;
    for (int k = 0; k < count; k++) apply((first + k) % RING);

    for (int k = 0; k < count; k++) begin
      int entry = (first + k) % RING;
      bit flip;
      bit zero;
      if (wb_tag[entry] < 0) continue;
      compare(entry, flip, zero);
      landed_tag.push_back(wb_tag[entry]);
      landed_flip.push_back(flip);
      landed_zero.push_back(zero);
    end

    wb_head  = (first + count) % RING;
    wb_count = wb_count - count;
  endfunction

  function void apply(int slot);
    for (int e = 0; e < EDGES; e++) begin
      int from;
      int to;
      if (!wb_write[slot][e]) continue;
      from = (slot * EDGES + e) * M;
      to   = wb_base[slot][e];
      for (int r = 0; r < wb_z[slot]; r++) begin
        int address = to + (r + wb_shift[slot][e]) % wb_z[slot];
        int value   = int'(lam[address]) + int'(wb_delta[from + r]);
        if (prior_stamp[address] != group) begin
          prior_stamp[address] = group;
          prior[address]       = lam[address];
        end
        if (value > LLR_MAX) value = LLR_MAX;
        if (value < -LLR_MAX) value = -LLR_MAX;
        lam[address] = byte'(value);
      end
    end
  endfunction

  // Changed flag of one write-back: in a written lane below Z, bit 7 differs
  // from before (flip) or the value written is 0 (zero)
  function void compare(int slot, output bit flip, output bit zero);
    flip = 0;
    zero = 0;
    for (int e = 0; e < EDGES; e++) begin
      if (!wb_write[slot][e]) continue;
      for (int r = 0; r < wb_z[slot]; r++) begin
        int address = wb_base[slot][e] + r;
        if ((prior[address] < 0) != (lam[address] < 0)) flip = 1;
        if (lam[address] == 0) zero = 1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row update
  // ---------------------------------------------------------------------------
  // Reads the posteriors now, updates the message entry at once and queues the
  // deltas to land at now + delay. The entry is written early because the fit
  // rules keep the next issue of the same row block delay cycles away, and the
  // two row blocks of a pair use different entries. The row blocks of a pair
  // are issued processor 0 first, so their write-backs land in that order:
  // both read the posteriors of cycle now, and a posterior that both update
  // ends as sat(sat(lambda + delta0) + delta1).
  function void issue(longint now, int entry, bit first, int processor = 0, int row = -1);
    int slot;
    int state;
    int q_sign[EDGES];
    int q_mag[EDGES];
    int r_old[EDGES];

    if (wb_count == RING) $fatal(1, "write-back queue overflow");
    slot = (wb_head + wb_count) % RING;
    if (tracing) begin
      trace_cycle.push_back(now);
      trace_processor.push_back(processor);
      trace_row.push_back(row);
    end
    read_satisfied = 1;
    read_zero      = 0;

    // Check lanes Z and above are masked
    for (int r = 0; r < z; r++) begin
      int lowest   = MSG_MAX + 1;
      int second   = MSG_MAX + 1;
      int holder   = 0;
      int parity   = 0;
      int new_bits = 0;
      int old_min1;
      int old_min2;
      int old_idx;
      int old_signs;
      int read_signs = 0;

      state     = entry * M + r;
      old_min1  = int'(min1[state]);
      old_min2  = int'(min2[state]);
      old_idx   = int'(idx[state]);
      old_signs = int'(signs[state]);

      for (int e = 0; e < EDGES; e++) begin
        int value;
        int q;
        int mag;
        if (!present[e]) continue;
        value = int'(lam[base[e] + (r + shift[e]) % z]);
        read_signs ^= int'(value < 0);
        if (value == 0) read_zero = 1;
        if (first) r_old[e] = 0;
        else begin
          mag      = (e == old_idx) ? old_min2 : old_min1;
          r_old[e] = old_signs[e] ? -mag : mag;
        end
        q         = value - r_old[e];
        q_sign[e] = int'(q < 0);
        mag       = q < 0 ? -q : q;
        if (mag > MSG_MAX) mag = MSG_MAX;
        q_mag[e] = mag;
        parity ^= q_sign[e];
        if (mag < lowest) begin
          second = lowest;
          lowest = mag;
          holder = e;
        end else if (mag < second) second = mag;
      end
      if (read_signs != 0) read_satisfied = 0;

      for (int e = 0; e < EDGES; e++) begin
        int mag;
        int sign;
        int r_new;
        if (!present[e]) continue;
        mag = ((e == holder) ? second : lowest) - BETA;
        if (mag < 0) mag = 0;
        sign = parity ^ q_sign[e];
        r_new = (sign != 0) ? -mag : mag;
        new_bits |= sign << e;
        wb_delta[(slot * EDGES + e) * M + r] = byte'(r_new - r_old[e]);
      end

      lowest = lowest - BETA;
      second = second - BETA;
      min1[state]  = byte'(lowest < 0 ? 0 : lowest);
      min2[state]  = byte'(second < 0 ? 0 : second);
      idx[state]   = byte'(holder);
      signs[state] = byte'(new_bits);
    end

    if (read_zero) read_satisfied = 0;
    wb_land[slot] = now + longint'(delay);
    wb_z[slot]    = z;
    wb_tag[slot]  = tag;
    for (int e = 0; e < EDGES; e++) begin
      wb_write[slot][e] = present[e] && writable[e];
      wb_base[slot][e]  = base[e];
      wb_shift[slot][e] = shift[e];
    end
    wb_count = wb_count + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Offline decoder
  // ---------------------------------------------------------------------------
  // Decodes one frame alone on the slot schedule of section 5, without a cycle
  // loop. llr holds the channel values of every position, position then bit,
  // and those of punctured beats enter as 0 whatever they hold; post
  // receives the posteriors of every position as captured at its exit.
  // Returns the status code of the set, and decodes only when it is 0.
  static function int decode_frame(dmg_cfg cfg, const ref byte llr[], output byte post[],
                                   input int delay = D, input dmg_engine given = null);
    dmg_engine engine;
    dmg_settle settle;
    int        status;
    int        s_step;
    longint    resolved;

    status = cfg.code(delay);
    post   = new[cfg.L * BITS];
    if (status != CODE_OK) return status;
    if (delay < 1 || cfg.R * delay >= RING) return CODE_FIT_WB;
    if (llr.size() < cfg.L * BITS) $fatal(1, "decode_frame: %0d channel values for L = %0d", llr.size(), cfg.L);
    if (cfg.ES != 0 && delay > F) $fatal(1, "decode_frame: early stopping needs D <= F, D = %0d", delay);

    // A given engine keeps its trace setting, for the self-test
    if (given == null) engine = new(delay);
    else begin
      engine       = given;
      engine.delay = delay;
      engine.drop_pending();
    end
    engine.issued_count  = 0;
    engine.skipped_count = 0;
    settle   = new(delay);
    resolved = -1;
    s_step   = cfg.spacing(delay);

    // Commit every position up front: no read of a position precedes its commit
    for (int t = 0; t < cfg.L; t++)
      for (int b = 0; b < BITS; b++) begin
        int value = int'(llr[t * BITS + b]);
        if (value < -CHAN_MAX) value = -CHAN_MAX;
        if (value > CHAN_MAX) value = CHAN_MAX;
        if (b < cfg.Z && t >= cfg.L - cfg.tails()) value = LLR_MAX;
        if (b >= cfg.Z && b < 2 * cfg.Z && !cfg.parity_sent(t, (b - cfg.Z) / LANES)) value = 0;
        if (b >= 2 * cfg.Z) value = 0;
        engine.lam[t * BITS + b] = byte'(value);
      end

    // Slots in order, events of a slot in cycle order. Step m of pass i issues
    // window index R m + p on processor p, both in cycle A + i S + m. The
    // grid starts with the frame, so row block t is position t.
    for (int s = 1; s <= cfg.L + cfg.W; s++) begin
      int     target   = s - 1 - cfg.W;
      longint capture  = wide(s * cfg.P + X);
      bit     captured = target < 0 || target >= cfg.L;

      for (int i = 0; i < cfg.I; i++)
        for (int m = 0; m < cfg.steps(); m++) begin
          longint at = wide(s * cfg.P + A + i * s_step + m);
          if (!captured && at >= capture) begin
            engine.exit_copy(target, capture, post);
            captured = 1;
          end
          engine.land(at);
          take_flags(engine, settle);
          while (resolved < at - 1) begin
            resolved++;
            settle.resolve(resolved, int'(resolved / longint'(cfg.P)), cfg.W);
          end
          settle.notes.delete();

          for (int p = 0; p < cfg.R; p++) begin
            int k  = cfg.R * m + p;
            int rb = s - cfg.W + k;
            if (k >= cfg.W || rb < 0 || rb >= cfg.L) continue;
            if (settle.decide(at, rb, cfg.ES != 0, p) == 1) begin
              engine.skipped_count++;
              continue;
            end
            engine.stage_frame_row(cfg, rb);
            engine.tag = settle.next_tag;
            engine.issue(at, rb % W_MOST, i == 0 && k == cfg.W - 1, p, rb);
            settle.add_visit(at, rb, p, !engine.read_satisfied);
            engine.issued_count++;
          end
        end

      if (!captured) engine.exit_copy(target, capture, post);
    end
    engine.tag = -1;
    return CODE_OK;
  endfunction

  // Write-back flags landed so far, to the visits they belong to
  static function void take_flags(dmg_engine engine, dmg_settle settle);
    while (engine.landed_tag.size() > 0)
      settle.landed(engine.landed_tag.pop_front(), engine.landed_flip.pop_front(), engine.landed_zero.pop_front());
  endfunction

  function void stage_frame_row(dmg_cfg cfg, int rb);
    clear_edges();
    z = cfg.Z;
    for (int j = 0; j < cfg.J; j++) begin
      int pos = rb - j;
      if (pos < 0) continue;
      for (int c = 0; c < COLS; c++) begin
        int e = 2 * (pos % DL) + c;
        present[e]  = 1;
        writable[e] = !(c == 0 && pos >= cfg.L - cfg.tails());
        base[e]     = pos * BITS + c * cfg.Z;
        shift[e]    = cfg.shift[pos % cfg.T][j][c];
      end
    end
  endfunction

  function void exit_copy(int t, longint at, ref byte post[]);
    land(at);
    for (int b = 0; b < BITS; b++) post[t * BITS + b] = lam[t * BITS + b];
  endfunction

  // ---------------------------------------------------------------------------
  // Dumps, one decimal per line, position then bit, 2Z bits a position
  // ---------------------------------------------------------------------------
  static function int dump_values(string path, dmg_cfg cfg, string what, const ref byte values[],
                                  input int delay = D);
    int fd = $fopen(path, "w");
    if (fd == 0) return -1;
    cfg.write_header(fd, delay);
    $fdisplay(fd, "// values = %s", what);
    $fdisplay(fd, "// positions = %0d", cfg.L);
    for (int t = 0; t < values.size() / BITS; t++)
      for (int b = 0; b < 2 * cfg.Z; b++) $fdisplay(fd, "%0d", values[t * BITS + b]);
    $fclose(fd);
    return 0;
  endfunction

  static function int dump_posteriors(string path, dmg_cfg cfg, const ref byte post[],
                                      input int delay = D);
    return dump_values(path, cfg, "posterior", post, delay);
  endfunction

  static function int dump_channel(string path, dmg_cfg cfg, const ref byte llr[],
                                   input int delay = D);
    return dump_values(path, cfg, "channel", llr, delay);
  endfunction
endclass
