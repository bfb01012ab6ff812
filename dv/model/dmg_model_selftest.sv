// =============================================================================
// dmg_model_selftest.sv : self-test of the reference model
// =============================================================================

// The design package, only to compare its build constants with the model's
`include "dmg_pkg.sv"

module dmg_model_selftest;
  import dmg_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Line faults
  // ---------------------------------------------------------------------------
  localparam int FAULT_MISSING = 0;
  localparam int FAULT_SOF     = 1;
  localparam int FAULT_LAST    = 2;
  localparam int FAULT_EXTRA   = 3;
  localparam int FAULT_STRAY   = 4;

  typedef struct {
    int t;
    int k;
    int kind;
  } fault_t;

  // ---------------------------------------------------------------------------
  // The code column by column, apart from the model's encoder and syndrome
  // ---------------------------------------------------------------------------
  class code_check;
    static function int info_count(dmg_cfg cfg);
      return cfg.L - cfg.J + 1;
    endfunction

    // Parity beats that position t sends, read bit by bit from its mask
    static function void sent_beats(dmg_cfg cfg, int t, output int beats[$]);
      bit [7:0] mask = 8'(cfg.PM[t % 4]);
      beats.delete();
      for (int n = 0; n < 2 * cfg.Q(); n++)
        if (!mask[n]) beats.push_back(n);
    endfunction

    static function bit punctured(dmg_cfg cfg, int t, int b);
      bit [7:0] mask = 8'(cfg.PM[t % 4]);
      return b >= cfg.Z && b < 2 * cfg.Z && mask[(b - cfg.Z) / LANES];
    endfunction

    static function int degree(int t, int j);
      return 2 * (t + 1 < j ? t + 1 : j);
    endfunction

    // Each bit set toggles the checks of the J row blocks that it joins. Bit b
    // of a position is lane b mod Z of column b div Z, and b runs to 2Z - 1.
    static function void syndrome(dmg_cfg cfg, const ref position_t word[], output int counts[]);
      int z        = cfg.Z;
      bit checks[] = new[cfg.L * M];
      counts = new[cfg.L];
      foreach (checks[k]) checks[k] = 0;
      for (int u = 0; u < cfg.L && u < word.size(); u++)
        for (int b = 0; b < 2 * z; b++) begin
          if (!word[u][b]) continue;
          for (int j = 0; j < cfg.J && u + j < cfg.L; j++) begin
            int column = b / z;
            int r      = (b % z - cfg.shift[u % cfg.T][j][column] % z + z) % z;
            checks[(u + j) * M + r] ^= 1;
          end
        end
      foreach (counts[t]) begin
        counts[t] = 0;
        for (int r = 0; r < z; r++) counts[t] += checks[t * M + r];
      end
    endfunction

    static function int unsatisfied(dmg_cfg cfg, const ref position_t word[]);
      int counts[];
      int total = 0;
      syndrome(cfg, word, counts);
      foreach (counts[t]) total += counts[t];
      return total;
    endfunction

    // Every check met, L positions, no information in the tail positions and
    // nothing past bit 2Z - 1
    static function bit is_codeword(dmg_cfg cfg, const ref position_t word[]);
      if (word.size() != cfg.L) return 0;
      foreach (word[t])
        for (int b = 0; b < BITS; b++)
          if (word[t][b] && (b >= 2 * cfg.Z || (t >= info_count(cfg) && b < cfg.Z))) return 0;
      return unsatisfied(cfg, word) == 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // A frame on the line and what came back of it
  // ---------------------------------------------------------------------------
  class sent_frame;
    dmg_cfg    cfg;
    longint    start;
    longint    stop;
    bit        new_set;
    bit        emitted;
    fault_t    faults[$];
    position_t word[];
    byte       llr[];
    byte       expected[];
    byte       received[];
    bit        hard[];
    bit [3:0]  user[];
    int        beats_seen;

    function new(dmg_cfg cfg, longint start);
      this.cfg   = cfg.copy();
      this.start = start;
      stop       = start + length();
      new_set    = 0;
      emitted    = 1;
      received   = new[cfg.L * BITS];
      hard       = new[cfg.L * M];
      user       = new[cfg.L];
      beats_seen = 0;
    endfunction

    function longint length();
      return wide(cfg.L * cfg.P);
    endfunction

    // Line and soft beats of a position, 4Q
    function int beats();
      return 4 * cfg.Q();
    endfunction

    function int beats_due(bit variant_a);
      int count = 0;
      if (variant_a) return cfg.L * cfg.Q();
      for (int t = 0; t < cfg.L; t++) count += line_end(t) - first_beat(t);
      return count;
    endfunction

    function bit is_tail(int t);
      return t > cfg.L - cfg.J;
    endfunction

    // First cycle after the last line beat of position t
    function int line_end(int t);
      int sent[$];
      code_check::sent_beats(cfg, t, sent);
      return beats() / 2 + sent.size();
    endfunction

    // Beat of position t sent at cycle k
    function int beat_on(int t, int k);
      int sent[$];
      if (k < beats() / 2) return k;
      code_check::sent_beats(cfg, t, sent);
      return beats() / 2 + sent[k - beats() / 2];
    endfunction

    function bit due(int t, int k);
      return k < line_end(t) && !(is_tail(t) && k < beats() / 2);
    endfunction

    function int first_beat(int t);
      return is_tail(t) ? beats() / 2 : 0;
    endfunction

    // Random information, encoded, then channel values around the codeword
    function void fill(int kind);
      column_t info[] = new[code_check::info_count(cfg)];
      byte     magnitude[];
      foreach (info[t])
        for (int b = 0; b < M; b += 32) info[t][b +: 32] = $urandom;
      dmg_code::encode(cfg, info, word);
      magnitude = new[cfg.L * BITS];
      foreach (magnitude[k]) begin
        case (kind)
          0:       magnitude[k] = byte'(CHAN_MAX);
          1:       magnitude[k] = byte'(int'($urandom_range(40)) - 14);
          default: magnitude[k] = byte'(int'($urandom_range(62)) - 31);
        endcase
      end
      dmg_code::map_word(word, magnitude, llr);

      // Full-scale noise also sends -32, which the decoder takes as -31
      if (kind == 2)
        foreach (llr[k]) if ($urandom_range(15) == 0) llr[k] = -8'sd32;
    endfunction

    function int fault_at(int t, int k);
      foreach (faults[n])
        if (faults[n].t == t && faults[n].k == k) return faults[n].kind;
      return -1;
    endfunction

    function bit flagged(int t);
      foreach (faults[n])
        if (faults[n].t == t) return 1;
      return 0;
    endfunction

    // One fault of each kind on four different positions after the first
    function void add_faults();
      int taken[$];
      int t;
      for (int kind = FAULT_MISSING; kind <= FAULT_EXTRA; kind++) begin
        int k;
        // At P = 4Q an extra beat fits only in a tail position, so the other
        // faults leave position L-1 free for it
        if (kind == FAULT_EXTRA && cfg.P == beats()) t = cfg.L - 1 - $urandom_range(cfg.J - 2);
        else t = 1 + $urandom_range(cfg.L - (cfg.P == beats() ? 3 : 2));
        if (t inside {taken}) begin
          kind--;
          continue;
        end
        if (kind == FAULT_EXTRA)
          k = is_tail(t) ? $urandom_range(beats() / 2 - 1) : beats() + $urandom_range(cfg.P - beats() - 1);
        else if (is_tail(t)) k = beats() / 2 + $urandom_range(beats() / 2 - 1);
        else k = $urandom_range(beats() - 1);
        if (kind == FAULT_EXTRA && !is_tail(t) && cfg.P == beats()) begin
          kind--;
          continue;
        end
        taken.push_back(t);
        faults.push_back('{t, k, kind});
      end
    endfunction

    // Channel values as the decoder keeps them, missing and punctured beats as 0
    function void heard_values(output byte heard[]);
      heard = llr;
      foreach (heard[k]) if (code_check::punctured(cfg, k / BITS, k % BITS)) heard[k] = 0;
      foreach (faults[n])
        if (faults[n].kind == FAULT_MISSING || faults[n].kind == FAULT_SOF)
          for (int i = 0; i < LANES; i++) heard[faults[n].t * BITS + faults[n].k * LANES + i] = 0;
    endfunction

    // Offline decode of what the decoder keeps
    function int decode();
      byte heard[];
      heard_values(heard);
      return dmg_engine::decode_frame(cfg, heard, expected);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Driver around one model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
  } bus_op_t;

  class bench;
    dmg_model   model;
    sent_frame  frames[$];
    bus_op_t    ops[$];
    bit         bus_access;
    bit [31:0]  reads[$];
    bit         read_errors[$];
    longint     cycle;
    int         beat_errors;
    string      first_error;

    // Processors that issued and skipped in each cycle, while log_steps is set
    bit              log_steps;
    int              shadow_es;
    int              shadow_pm[4];
    longint          step_cycle[$];
    bit [R_MOST-1:0] step_issued[$];
    bit [R_MOST-1:0] step_skipped[$];

    function new(bit variant_a = 0, int rows = R_BUILD);
      model       = new(variant_a, rows);
      log_steps   = 0;
      shadow_es   = 0;
      shadow_pm   = '{default: 0};
      cycle       = 0;
      bus_access  = 0;
      beat_errors = 0;
      first_error = "";
    endfunction

    function void fault(string what);
      if (beat_errors == 0) first_error = what;
      beat_errors++;
    endfunction

    function void reset(int cycles = 2);
      shadow_es = 0;
      shadow_pm = '{default: 0};
      repeat (cycles) begin
        model.tick(0, 0, '0, '0, 0, 1, 1, 1, 12'(ADDR_CFG_W), 32'h9, 4'hF, 0, '0, 0);
        if (model.exp_soft_valid || model.exp_hard_valid || model.exp_irq || model.exp_prdata != 0 || model.exp_pslverr)
          fault($sformatf("cycle %0d: activity during reset", cycle));
        cycle++;
      end
    endfunction

    function sent_frame send(dmg_cfg cfg, longint start, int kind);
      sent_frame frame = new(cfg, start);
      frame.fill(kind);
      frames.push_back(frame);
      return frame;
    endfunction

    function longint end_of_frames();
      longint last = cycle;
      foreach (frames[n])
        if (frames[n].stop > last) last = frames[n].stop;
      return last;
    endfunction

    function void write(int addr, bit [31:0] data);
      ops.push_back('{1, 12'(addr), data});
    endfunction

    function void read(int addr);
      ops.push_back('{0, 12'(addr), 0});
    endfunction

    // Shadow set, then APPLY_DEC
    function void shadow(dmg_cfg cfg);
      write(ADDR_CFG_W, cfg.W);
      write(ADDR_CFG_I, cfg.I);
      write(ADDR_CFG_P, cfg.P);
      write(ADDR_CFG_L, cfg.L);
      write(ADDR_CFG_T, cfg.T);
      write(ADDR_CFG_J, cfg.J);
      write(ADDR_CFG_Z, cfg.Z);
      if (cfg.ES != shadow_es) write(ADDR_CFG_ES, cfg.ES);
      shadow_es = cfg.ES;
      if (cfg.PM != shadow_pm) write(ADDR_CFG_PM, {8'(cfg.PM[3]), 8'(cfg.PM[2]), 8'(cfg.PM[1]), 8'(cfg.PM[0])});
      shadow_pm = cfg.PM;
      for (int n = 0; n < 32; n++) write(ADDR_TABLE + 4 * n, cfg.entry(n));
    endfunction

    function void apply(dmg_cfg cfg);
      shadow(cfg);
      write(ADDR_COMMAND, 1);
    endfunction

    // An access phase in the current cycle, without a setup cycle before it
    function bit [31:0] access_now(bit write_access, int addr, bit [31:0] data = 0);
      if (ops.size() != 0) $fatal(1, "access_now with accesses queued");
      ops.push_back('{write_access, 12'(addr), data});
      bus_access = 1;
      step();
      return model.exp_prdata;
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    function void step();
      bit               valid   = 0;
      bit [LANES*6-1:0] data    = '0;
      bit [1:0]         user    = '0;
      bit               last    = 0;
      bit               psel    = 0;
      bit               penable = 0;
      bit               pwrite  = 0;
      bit [11:0]        paddr   = '0;
      bit [31:0]        pwdata  = '0;

      foreach (frames[n]) begin
        sent_frame f = frames[n];
        longint    relative = cycle - f.start;
        int        t;
        int        k;
        int        kind;
        if (relative < 0 || cycle >= f.stop) continue;
        t    = int'(relative / longint'(f.cfg.P));
        k    = int'(relative % longint'(f.cfg.P));
        kind = f.fault_at(t, k);
        if (!f.due(t, k)) begin
          if (kind == FAULT_EXTRA || kind == FAULT_STRAY) begin
            valid = 1;
            data  = dmg_code::line_beat(f.llr, t, f.beats() - 1);
            user  = {1'b0, kind == FAULT_STRAY};
          end
          continue;
        end
        if (kind == FAULT_MISSING) continue;
        valid = 1;
        data  = dmg_code::line_beat(f.llr, t, f.beat_on(t, k));
        user  = {f.new_set && t == 0 && k == 0, (t == 0 && k == 0) || kind == FAULT_SOF};
        last  = (t == f.cfg.L - 1 && k == f.line_end(t) - 1) != (kind == FAULT_LAST);
      end

      if (ops.size() > 0) begin
        psel    = 1;
        penable = bus_access;
        pwrite  = ops[0].write;
        paddr   = ops[0].addr;
        pwdata  = ops[0].data;
      end

      model.tick(1, valid, data, user, last, psel, penable, pwrite, paddr, pwdata, 4'hF, 0, '0, 0);
      if (log_steps && (model.step_issued != 0 || model.step_skipped != 0)) begin
        step_cycle.push_back(cycle);
        step_issued.push_back(model.step_issued);
        step_skipped.push_back(model.step_skipped);
      end

      if (psel && penable) begin
        if (!ops[0].write) begin
          reads.push_back(model.exp_prdata);
          read_errors.push_back(model.exp_pslverr);
        end
        void'(ops.pop_front());
        bus_access = 0;
      end else if (psel) bus_access = 1;

      observe(cycle + 1);
      cycle++;
    endfunction

    // Decoder output expected from the driver's own schedule: first beat
    // (W+2)*P after the beat was due
    function void observe(longint at);
      bit due = 0;
      bit valid = model.variant_a ? model.exp_hard_valid : model.exp_soft_valid;
      foreach (frames[n]) begin
        sent_frame f = frames[n];
        longint    relative = at - f.start - wide((f.cfg.W + 2) * f.cfg.P);
        int        t;
        int        k;
        int        beat;
        bit [3:0]  user;
        bit        last;
        if (!f.emitted || relative < 0 || relative >= f.length()) continue;
        t    = int'(relative / longint'(f.cfg.P));
        k    = int'(relative % longint'(f.cfg.P));
        beat = k - f.first_beat(t);
        if (model.variant_a ? (beat < 0 || beat >= f.cfg.Q()) : !f.due(t, k)) continue;
        due = 1;
        if (!valid) begin
          fault($sformatf("cycle %0d: no beat %0d of position %0d", at, k, t));
          continue;
        end
        user = model.variant_a ? model.exp_hard_user : model.exp_soft_user;
        last = model.variant_a ? model.exp_hard_last : model.exp_soft_last;
        if (user[0] != (t == 0 && k == 0) || user[1] != f.is_tail(t) ||
            last != (t == f.cfg.L - 1 && (model.variant_a ? beat == f.cfg.Q() - 1 : k == f.line_end(t) - 1)))
          fault($sformatf("cycle %0d: framing of beat %0d of position %0d", at, k, t));
        if (model.variant_a) begin
          if (f.is_tail(t) && model.exp_hard_data != '0) fault($sformatf("cycle %0d: tail data not zero", at));
          for (int i = 0; i < INFO_LANES; i++) f.hard[t * M + beat * INFO_LANES + i] = model.exp_hard_data[i];
        end else
          for (int i = 0; i < LANES; i++)
            f.received[t * BITS + f.beat_on(t, k) * LANES + i] = byte'(model.exp_soft_data[8 * i +: 8]);
        if (beat == 0) f.user[t] = user;
        else if (user[3:2] != f.user[t][3:2])
          fault($sformatf("cycle %0d: flags change inside position %0d", at, t));
        f.beats_seen++;
      end
      if (!due && valid) fault($sformatf("cycle %0d: beat nobody sent", at));
      if (model.variant_a ? model.exp_soft_valid : model.exp_hard_valid) fault($sformatf("cycle %0d: other variant's output", at));
    endfunction

    function void run_until(longint limit);
      while (cycle < limit) step();
    endfunction

    function void run_bus();
      while (ops.size() > 0) step();
    endfunction

    // Quiet: the last frame is out and the decoder has been idle for a slot
    function void run_quiet();
      run_until(end_of_frames() + wide((W_MAX + 4) * 256));
      run_bus();
    endfunction

    // -------------------------------------------------------------------------
    // Results of one frame
    // -------------------------------------------------------------------------
    function int posterior_mismatches(sent_frame f);
      int wrong = 0;
      for (int t = 0; t < f.cfg.L; t++)
        for (int b = f.is_tail(t) ? f.cfg.Z : 0; b < 2 * f.cfg.Z; b++)
          if (!code_check::punctured(f.cfg, t, b) && f.received[t * BITS + b] != f.expected[t * BITS + b]) wrong++;
      return wrong;
    endfunction

    function int hard_mismatches(sent_frame f);
      int wrong = 0;
      for (int t = 0; t < code_check::info_count(f.cfg); t++)
        for (int b = 0; b < f.cfg.Z; b++)
          if (f.hard[t * M + b] != (f.expected[t * BITS + b] < 0)) wrong++;
      return wrong;
    endfunction

    function int decision_mismatches(sent_frame f);
      int wrong = 0;
      if (model.variant_a) begin
        for (int t = 0; t < code_check::info_count(f.cfg); t++)
          for (int b = 0; b < f.cfg.Z; b++)
            if (f.hard[t * M + b] != f.word[t][b]) wrong++;
        return wrong;
      end
      for (int t = 0; t < f.cfg.L; t++)
        for (int b = f.is_tail(t) ? f.cfg.Z : 0; b < 2 * f.cfg.Z; b++)
          if (!code_check::punctured(f.cfg, t, b) && (f.received[t * BITS + b] < 0) != f.word[t][b]) wrong++;
      return wrong;
    endfunction

    // Records against the driver's schedule, emitted frames in order
    function int latency_faults();
      int        wrong   = 0;
      int        counted = 0;
      sent_frame out[$];
      foreach (frames[n]) if (frames[n].emitted) out.push_back(frames[n]);
      foreach (out[n]) counted += out[n].cfg.L;
      if (model.num_records() != counted) wrong++;
      for (int k = 0; k < model.num_records(); k++) begin
        dmg_position_record record = model.get_record(k);
        sent_frame          f;
        longint             due;
        if (record.frame - first_record_frame() >= out.size()) begin
          wrong++;
          continue;
        end
        f   = out[record.frame - first_record_frame()];
        due = f.start + wide(record.position * f.cfg.P + f.first_beat(record.position));
        if (record.reference_cycle != due) wrong++;
        if (record.output_cycle - record.reference_cycle != wide((f.cfg.W + 2) * f.cfg.P)) wrong++;
      end
      return wrong;
    endfunction

    function int first_record_frame();
      return model.num_records() > 0 ? model.get_record(0).frame : 0;
    endfunction

    // Place of a frame among the emitted ones, as the records number them
    function int emitted_index(sent_frame f);
      int index = 0;
      foreach (frames[n]) begin
        if (frames[n] == f) return f.emitted ? index : -1;
        if (frames[n].emitted) index++;
      end
      return -1;
    endfunction

    // Exit syndrome counts of the records against the decisions sent out,
    // punctured bits from the offline decoder because they are not sent
    function int syndrome_faults(sent_frame f);
      position_t decided[] = new[f.cfg.L];
      int        counts[];
      int        index = emitted_index(f);
      int        wrong = 0;
      int        seen  = 0;
      foreach (decided[t])
        for (int b = 0; b < BITS; b++)
          decided[t][b] = b < 2 * f.cfg.Z && (b >= f.cfg.Z || !f.is_tail(t)) &&
                          (code_check::punctured(f.cfg, t, b) ? f.expected[t * BITS + b] : f.received[t * BITS + b]) < 0;
      code_check::syndrome(f.cfg, decided, counts);
      for (int k = 0; k < model.num_records(); k++) begin
        dmg_position_record record = model.get_record(k);
        if (record.frame - first_record_frame() != index) continue;
        seen++;
        if (record.unsatisfied != counts[record.position] || record.user[2] != (counts[record.position] != 0))
          wrong++;
      end
      return wrong + (seen != f.cfg.L);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Corrected bits of the records against the posteriors sent out, over the
  // 2Z bits of each position less the pinned and punctured ones
  // ---------------------------------------------------------------------------
  function automatic int corrected_faults(bench b, sent_frame f);
    byte heard[];
    int  index = b.emitted_index(f);
    int  wrong = 0;
    f.heard_values(heard);
    for (int k = 0; k < b.model.num_records(); k++) begin
      dmg_position_record record = b.model.get_record(k);
      int                 t      = record.position;
      int                 count  = 0;
      if (record.frame - b.first_record_frame() != index) continue;
      for (int bit_index = f.is_tail(t) ? f.cfg.Z : 0; bit_index < 2 * f.cfg.Z; bit_index++)
        if (!code_check::punctured(f.cfg, t, bit_index))
          count += (f.received[t * BITS + bit_index] < 0) != (heard[t * BITS + bit_index] < 0);
      wrong += record.corrected != count;
    end
    return wrong;
  endfunction

  // ---------------------------------------------------------------------------
  // Tally
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic void check_bench(bench b, string name);
    check(b.latency_faults() == 0, $sformatf("%s: %0d latency faults", name, b.latency_faults()));
    check(b.beat_errors == 0, $sformatf("%s: %0d beat faults, first: %s", name, b.beat_errors, b.first_error));
  endfunction

  function automatic dmg_cfg small_set(int w, int i, int p, int l, int q = 4, int rows = R_BUILD);
    dmg_cfg set = new(rows);
    set.W = w;
    set.I = i;
    set.P = p;
    set.L = l;
    set.Z = q * M / 4;
    fold(set);
    return set;
  endfunction

  // Entries reduced below Z, as the set needs them
  function automatic void fold(dmg_cfg set);
    foreach (set.shift[e, j, c]) set.shift[e][j][c] = set.shift[e][j][c] % set.Z;
  endfunction

  // W and P of the grid of another set; Z falls back to the other set's when
  // its beats do not fit, and I drops until the set fits
  function automatic void share_grid(dmg_cfg set, dmg_cfg grid);
    set.W = grid.W;
    set.P = grid.P;
    if (4 * set.Q() > set.P) begin
      set.Z = grid.Z;
      fold(set);
    end
    while (set.code() != 0 && set.I > 1) set.I--;
    if (set.code() != 0) $fatal(1, "share_grid: %s does not fit", set.describe());
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder and syndrome
  // ---------------------------------------------------------------------------
  function automatic bit info_kept(dmg_cfg cfg, position_t word, column_t info);
    for (int r = 0; r < cfg.Z; r++)
      if (word[r] != info[r]) return 0;
    return 1;
  endfunction

  function automatic void test_encoder(int rounds);
    for (int n = 0; n < rounds; n++) begin
      dmg_cfg    cfg = new();
      dmg_cfg    other;
      column_t   info[];
      position_t word[];
      position_t again[];
      int        t;
      int        b;
      int        tail_info = 0;
      cfg.draw(64, 16, 40, 1 + n % 4);
      cfg.J = 3 + n / 4 % 2;
      check(cfg.tails() == cfg.J - 1, $sformatf("%0d tail positions, %s", cfg.tails(), cfg.describe()));
      info = new[code_check::info_count(cfg)];
      foreach (info[k])
        for (int bit_index = 0; bit_index < M; bit_index += 32) info[k][bit_index +: 32] = $urandom;
      dmg_code::encode(cfg, info, word);
      check(dmg_code::is_codeword(cfg, word), $sformatf("encoder codeword, %s", cfg.describe()));
      check(code_check::is_codeword(cfg, word), $sformatf("codeword by columns, %s", cfg.describe()));

      // Information kept in place, up to position L-J, and none after it
      t = $urandom_range(code_check::info_count(cfg) - 1);
      check(info_kept(cfg, word[t], info[t]), $sformatf("information column kept, %s", cfg.describe()));
      check(info_kept(cfg, word[cfg.L - cfg.J], info[cfg.L - cfg.J]), $sformatf("last information position L-J, %s",
                                                                              cfg.describe()));
      for (int p = cfg.L - cfg.J + 1; p < cfg.L; p++)
        for (int r = 0; r < cfg.Z; r++) tail_info += word[p][r];
      check(tail_info == 0, $sformatf("%0d tail positions hold information, %s", tail_info, cfg.describe()));

      // Row block degrees 2, 4, 6 and then 2J
      for (int row = 0; row < DL + 2; row++) begin
        dmg_engine engine = new();
        int        edges  = 0;
        engine.stage_frame_row(cfg, row);
        foreach (engine.present[e]) edges += engine.present[e];
        check(edges == code_check::degree(row, cfg.J), $sformatf("row block %0d has %0d edges, %s", row, edges,
                                                                 cfg.describe()));
      end

      // Entries with j >= J take no part in the code
      other = cfg.copy();
      for (int e = 0; e < T_MAX; e++)
        for (int j = cfg.J; j < DL; j++)
          for (int c = 0; c < COLS; c++) other.shift[e][j][c] = $urandom_range(M - 1);
      for (int e = cfg.T; e < T_MAX; e++)
        for (int j = 0; j < DL; j++)
          for (int c = 0; c < COLS; c++) other.shift[e][j][c] = $urandom_range(M - 1);
      check(other.code() == CODE_OK, $sformatf("unused entries at or above Z accepted, %s", cfg.describe()));
      dmg_code::encode(other, info, again);
      check(again == word, $sformatf("entries j >= J change the codeword, %s", cfg.describe()));

      // A (3,6) codeword is no (4,8) codeword
      if (cfg.J == 3) begin
        other   = cfg.copy();
        other.J = 4;
        check(code_check::unsatisfied(other, word) > 0, $sformatf("(3,6) word meets the (4,8) checks, %s",
                                                                  cfg.describe()));
      end

      // One flipped bit shows
      t = $urandom_range(cfg.L - 1);
      b = (t >= code_check::info_count(cfg)) ? cfg.Z + $urandom_range(cfg.Z - 1) : $urandom_range(2 * cfg.Z - 1);
      word[t][b] = !word[t][b];
      check(dmg_code::unsatisfied(cfg, word) > 0, $sformatf("single error seen at %0d.%0d, %s", t, b, cfg.describe()));
      check(dmg_code::unsatisfied(cfg, word) == code_check::unsatisfied(cfg, word),
            $sformatf("syndrome weight by rows and by columns, %s", cfg.describe()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  // PARAM bits 19:16 D = 5 and 23:20 W_MAX mod 16, 8 at R = 1 and 0 at R = 2
  function automatic bit [31:0] param_fields(int rows);
    return rows == 1 ? 32'h0085_0000 : 32'h0005_0000;
  endfunction

  // CAPABILITY bits 3:0 R and 12:8 W_MAX, without M
  function automatic bit [31:0] capability_fields(int rows);
    return rows == 1 ? 32'h0000_0801 : 32'h0000_1002;
  endfunction

  function automatic void test_registers();
    bench   b   = new();
    dmg_cfg set = new();
    b.reset();
    b.read(ADDR_ID);
    b.read(ADDR_PARAM);
    b.read(ADDR_CTRL);
    b.read(ADDR_STATUS);
    b.read(ADDR_DEC_ACTIVE);
    b.read(ADDR_DEC_ACTIVE_L);
    b.read(ADDR_CFG_W);
    b.read('h060);
    b.read(ADDR_TABLE + 4 * 9);
    b.read(ADDR_COMMAND);
    b.read(ADDR_ENC_ACTIVE);
    b.read(ADDR_VERSION);
    b.read(ADDR_CFG_J);
    b.read(ADDR_CFG_Z);
    b.read(ADDR_CAPABILITY);
    b.run_bus();
    check(b.reads[0] == 32'h444D_4701 && !b.read_errors[0], "ID");
    check(b.reads[1] == (32'(M) | param_fields(R_BUILD)), $sformatf("PARAM reads %h", b.reads[1]));
    check(b.reads[2] == 32'h1, $sformatf("CTRL reads %h", b.reads[2]));
    check(b.reads[3] == 32'h4FF, $sformatf("STATUS after reset reads %h", b.reads[3]));
    check(b.reads[4] == (32'h0010_4028 | (32'(SHIPPED_T) << 8)), $sformatf("DEC_ACTIVE reads %h", b.reads[4]));
    check(b.reads[5] == (32'd64 | 32'(M) << 16), $sformatf("DEC_ACTIVE_L reads %h", b.reads[5]));
    check(b.reads[6] == 8, "CFG_W reset, the write during reset ignored");
    check(b.reads[7] == 0 && b.read_errors[7], "unlisted read errors");
    check(b.reads[8] == 32'(set.entry(9)), "TABLE[9] holds the shipped entry");
    check(b.reads[9] == 0 && !b.read_errors[9], "COMMAND reads 0");
    check(b.reads[10] == 0 && !b.read_errors[10], "ENC_ACTIVE reads 0 in variant B");
    check(b.reads[11] == 32'h0000_0107 && !b.read_errors[11], $sformatf("VERSION reads %h", b.reads[11]));
    check(b.reads[12] == 4 && !b.read_errors[12], $sformatf("CFG_J reads %h after reset", b.reads[12]));
    check(b.reads[13] == M && !b.read_errors[13], $sformatf("CFG_Z reads %h after reset", b.reads[13]));
    check(b.reads[14] == (capability_fields(R_BUILD) | 32'(M) << 16) && !b.read_errors[14],
          $sformatf("CAPABILITY reads %h", b.reads[14]));

    // Read-only and unlisted writes
    void'(b.access_now(1, ADDR_ID, 0));
    check(b.model.exp_pslverr == 1, "write to ID errors");
    void'(b.access_now(1, ADDR_VERSION, 32'hFFFF_FFFF));
    check(b.model.exp_pslverr == 1, "write to VERSION errors");
    check(b.access_now(0, ADDR_VERSION) == 32'h0000_0107, "VERSION after a write");
    void'(b.access_now(1, ADDR_CAPABILITY, 0));
    check(b.model.exp_pslverr == 1, "write to CAPABILITY errors");
    void'(b.access_now(1, ADDR_CFG_W, 32'h0000_00FF));
    check(b.access_now(0, ADDR_CFG_W) == 32'h0000_001F, "CFG_W holds bits 4 to 0");
    void'(b.access_now(1, ADDR_CFG_W, 32'h0000_0008));
    void'(b.access_now(1, 'h17C + 4, 0));
    check(b.model.exp_pslverr == 1, "write past TABLE errors");
    void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_CADENCE, 0));
    check(b.model.exp_pslverr == 0, "counter write accepted");

    // Strobes
    b.model.tick(1, 0, '0, '0, 0, 1, 1, 1, 12'(ADDR_CFG_L), 32'h0000_0302, 4'b0001, 0, '0, 0);
    b.cycle++;
    check(b.access_now(0, ADDR_CFG_L) == 32'h0000_0002, "CFG_L low byte only");
    void'(b.access_now(1, ADDR_CFG_P, 32'h0000_01FF));
    check(b.access_now(0, ADDR_CFG_P) == 32'h0000_00FF, "CFG_P drops bits above its field");
    void'(b.access_now(1, ADDR_CFG_J, 32'h0000_00FB));
    check(b.access_now(0, ADDR_CFG_J) == 32'h0000_0003, "CFG_J drops bits above its field");
    check(b.model.exp_pslverr == 0, "CFG_J is listed");
    void'(b.access_now(1, ADDR_CFG_J, 32'h0000_0004));
    void'(b.access_now(1, ADDR_CFG_Z, 32'hFFFF_FFFF));
    check(b.access_now(0, ADDR_CFG_Z) == (32'd2 * M - 1), "CFG_Z holds bits log2(M) to 0");
    check(b.model.exp_pslverr == 0, "CFG_Z is listed");
    void'(b.access_now(1, ADDR_CFG_Z, 32'(M / 4)));
    check(b.access_now(0, ADDR_CFG_Z) == M / 4, "CFG_Z written");
    check(b.access_now(0, ADDR_DEC_ACTIVE_L) == (32'd64 | 32'(M) << 16), "DEC_ACTIVE_L keeps Z until an APPLY");
    void'(b.access_now(1, ADDR_CFG_Z, 32'(M)));

    // W1C and enable
    void'(b.access_now(1, ADDR_CFG_W, 3));
    void'(b.access_now(1, ADDR_COMMAND, 1));
    void'(b.access_now(1, ADDR_IRQ_ENABLE, 1));
    check(b.model.exp_irq == 1, "irq follows REFUSED once enabled");
    void'(b.access_now(1, ADDR_IRQ_STATUS, 32'h3E));
    check(b.model.exp_irq == 1, "W1C of other bits keeps REFUSED");
    void'(b.access_now(1, ADDR_IRQ_STATUS, 32'h01));
    check(b.model.exp_irq == 0, "W1C clears REFUSED");
    check(b.beat_errors == 0, $sformatf("registers: %s", b.first_error));
  endfunction

  // ---------------------------------------------------------------------------
  // Refused sets
  // ---------------------------------------------------------------------------
  typedef struct {
    int w;
    int i;
    int p;
    int l;
    int t;
    int j;
    int code;
    int q;
    int entries;
  } refusal_t;

  // q = 0 keeps Z = M, q = 1 to 4 sets Z = qM/4, and q below 0 sets an illegal
  // Z (0, a value off the quarters, M + M/4). entries 0 keeps the shipped
  // entries, 1 folds every entry below Z, 2 folds only the entries in use
  // (e < T and j < J), and 3 folds them all and puts Z into the last entry in
  // use.
  function automatic void set_z(dmg_cfg set, int q, int entries);
    dmg_cfg shipped = new();
    set.shift = shipped.shift;
    case (q)
      0:       set.Z = M;
      -1:      set.Z = 0;
      -2:      set.Z = M / 4 + 1;
      -3:      set.Z = M + M / 4;
      default: set.Z = q * M / 4;
    endcase
    if (q <= 0 || entries == 0) return;
    for (int e = 0; e < T_MAX; e++)
      for (int j = 0; j < DL; j++)
        for (int c = 0; c < COLS; c++)
          if (entries != 2 || (e < set.T && j < set.J)) set.shift[e][j][c] = set.shift[e][j][c] % set.Z;
    if (entries == 3) set.shift[set.T - 1][set.J - 1][1] = set.Z;
  endfunction

  // Codes of release 1.2 at R = 1, where N = W and W_MAX = 8
  function automatic void test_refused_one();
    refusal_t cases[] = '{
      '{ 6, 2,  16,  64, 3, 4, 0, 0, 0},
      '{16, 2,  16,  64, 3, 4, 1, 0, 0},
      '{ 8, 2,  15,  64, 3, 4, 6, 0, 0},
      '{ 3, 2,  16,  64, 3, 4, 1, 0, 0},
      '{ 9, 0,  10,   5, 0, 4, 1, 0, 0},
      '{ 6, 0,  16,  64, 3, 4, 2, 0, 0},
      '{ 6, 9,  16,  64, 3, 4, 2, 0, 0},
      '{ 6, 2,  15,  64, 3, 4, 11, 0, 0},
      '{ 6, 2,   7,  64, 3, 4, 3, 0, 0},
      '{ 6, 2,  16,  15, 3, 4, 4, 0, 0},
      '{ 6, 2,  16, 513, 0, 4, 4, 0, 0},
      '{ 6, 2,  16, 512, 0, 4, 5, 0, 0},
      '{ 6, 2,  16,  64, 5, 4, 5, 0, 0},
      '{ 8, 3,  16,  64, 3, 4, 6, 0, 0},
      '{ 8, 2,  16,  16, 4, 4, 0, 0, 0},
      '{ 4, 4,  20,  64, 1, 4, 7, 0, 0},
      '{ 5, 4,  20,  64, 1, 4, 7, 0, 0},
      '{ 5, 4,  21,  64, 1, 4, 0, 0, 0},
      '{ 8, 8,  63, 512, 4, 4, 6, 0, 0},
      '{ 8, 8,  64, 512, 4, 4, 0, 0, 0},
      '{ 6, 2,  16,  64, 3, 3, 0, 0, 0},
      '{ 8, 8,  64,  16, 1, 3, 0, 0, 0},
      '{ 6, 2,  16,  64, 3, 2, 8, 0, 0},
      '{ 6, 2,  16,  64, 3, 5, 8, 0, 0},
      '{ 6, 2,  16,  64, 3, 0, 8, 0, 0},
      '{ 6, 2,  16,  64, 3, 7, 8, 0, 0},
      '{ 6, 2,  16,  64, 3, 1, 8, 0, 0},
      '{ 3, 2,  16,  64, 3, 5, 1, 0, 0},
      '{ 6, 2,  16, 513, 3, 2, 4, 0, 0},
      '{ 8, 3,  16,  64, 3, 0, 6, 0, 0},
      '{ 5, 4,  20,  64, 1, 2, 7, 0, 0},
      '{ 5, 4,  21,  64, 1, 6, 8, 0, 0},
      '{ 6, 2,  16,  64, 3, 4, 0, 1, 1},
      '{ 6, 2,  16,  64, 3, 4, 0, 2, 1},
      '{ 6, 2,  16,  64, 3, 4, 0, 3, 1},
      '{ 6, 2,  16,  64, 3, 3, 0, 1, 2},
      '{ 6, 2,  16,  64, 3, 4, 10, 1, 0},
      '{ 6, 2,  16,  64, 3, 4, 10, 3, 3},
      '{ 6, 2,  16,  64, 2, 3, 10, 2, 3},
      '{ 6, 2,  16,  64, 3, 4, 9, -1, 1},
      '{ 6, 2,  16,  64, 3, 4, 9, -2, 1},
      '{ 6, 2,  16,  64, 3, 4, 9, -3, 1},
      '{ 6, 2,  16,  64, 3, 2, 8, -1, 1},
      '{ 9, 2,  16,  64, 3, 4, 1, -1, 3},
      '{ 4, 1,   8,  64, 3, 4, 0, 2, 1},
      '{ 4, 1,   8,  64, 3, 3, 0, 1, 1},
      '{ 4, 1,   8,  64, 3, 4, 11, 3, 1},
      '{ 4, 1,   8,  64, 3, 4, 11, 4, 1},
      '{ 4, 1,   7,  64, 3, 4, 3, 1, 1},
      '{ 4, 1,  12,  64, 3, 4, 0, 3, 1},
      '{ 4, 1,  12,  64, 3, 4, 11, 4, 1},
      '{ 4, 1,   8,  64, 3, 4, 10, 3, 3},
      '{ 5, 4,  21,  64, 1, 4, 10, 1, 3}
    };
    run_refusals(1, cases);
  endfunction

  // Codes at R = 2, N = ceil(W/2) and S = max(N, 5), worked out by hand
  function automatic void test_refused_two();
    refusal_t cases[] = '{
      '{16, 2,  16,  64, 3, 4, 0, 0, 0},
      '{16, 2,  15,  64, 3, 4, 6, 0, 0},
      '{17, 2,  16,  64, 3, 4, 1, 0, 0},
      '{ 3, 2,  16,  64, 3, 4, 1, 0, 0},
      '{31, 2,  16,  64, 3, 4, 1, 0, 0},
      '{16, 0,  16,  64, 3, 4, 2, 0, 0},
      '{15, 2,  16,  64, 3, 4, 0, 0, 0},
      '{ 5, 2,  16,  64, 3, 4, 0, 0, 0},
      '{16, 3,  24,  64, 3, 4, 0, 0, 0},
      '{16, 3,  23,  64, 3, 4, 6, 0, 0},
      '{16, 8,  64, 512, 4, 4, 0, 0, 0},
      '{16, 8,  63, 512, 4, 4, 6, 0, 0},
      '{ 9, 3,  16,  64, 3, 4, 0, 0, 0},
      '{ 9, 3,  15,  64, 3, 4, 7, 0, 0},
      '{ 8, 3,  16,  64, 3, 4, 0, 0, 0},
      '{ 8, 8,  40, 512, 4, 4, 7, 0, 0},
      '{ 8, 8,  41, 512, 4, 4, 0, 0, 0},
      '{10, 4,  20,  64, 1, 4, 7, 0, 0},
      '{10, 4,  21,  64, 1, 4, 0, 0, 0},
      '{11, 4,  23,  64, 1, 4, 6, 0, 0},
      '{11, 4,  24,  64, 1, 4, 0, 0, 0},
      '{ 4, 8,  40,  64, 1, 4, 7, 0, 0},
      '{ 4, 8,  41,  64, 1, 4, 0, 0, 0},
      '{16, 1,   8,  64, 3, 4, 0, 2, 1},
      '{16, 1,   8,  64, 3, 4, 11, 3, 1},
      '{16, 2,  16,  64, 3, 5, 8, 0, 0},
      '{16, 2,  16,  64, 3, 4, 9, -2, 1}
    };
    run_refusals(2, cases);
  endfunction

  // Each case through the registers of a model of that R
  function automatic void run_refusals(int rows, refusal_t cases[]);
    bench   b   = new(0, rows);
    dmg_cfg set = new(rows);
    int     n   = 0;
    b.reset();
    foreach (cases[k]) begin
      set.W = cases[k].w;
      set.I = cases[k].i;
      set.P = cases[k].p;
      set.L = cases[k].l;
      set.T = cases[k].t;
      set.J = cases[k].j;
      set_z(set, cases[k].q, cases[k].entries);
      check(set.code() == cases[k].code, $sformatf("code of %s is %0d", set.describe(), set.code()));
      b.write(ADDR_IRQ_STATUS, 32'h3F);
      b.apply(set);
      b.read(ADDR_STATUS);
      b.read(ADDR_IRQ_STATUS);
      b.run_bus();
      check(b.reads[n][3:0] == 4'(cases[k].code), $sformatf("STATUS code %0d for %s", b.reads[n][3:0], set.describe()));
      check(b.reads[n][8] == 1, "DEC_PENDING kept by a refused set");
      check(b.reads[n + 1][0] == (cases[k].code != 0), "REFUSED interrupt bit");
      n += 2;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decoding through the cycle model
  // ---------------------------------------------------------------------------
  function automatic void check_frame(bench b, sent_frame f, string name, bit noiseless);
    int status = f.decode();
    check(status == 0, $sformatf("%s: offline decode ran (code %0d)", name, status));
    check(f.beats_seen == f.beats_due(b.model.variant_a),
          $sformatf("%s: %0d of %0d beats out", name, f.beats_seen, f.beats_due(b.model.variant_a)));
    if (b.model.variant_a)
      check(b.hard_mismatches(f) == 0,
            $sformatf("%s: %0d hard decisions differ from the offline decoder, %s", name, b.hard_mismatches(f), f.cfg.describe()));
    else
      check(b.posterior_mismatches(f) == 0,
            $sformatf("%s: %0d posteriors differ from the offline decoder, %s", name, b.posterior_mismatches(f), f.cfg.describe()));
    if (!b.model.variant_a) begin
      check(b.syndrome_faults(f) == 0, $sformatf("%s: %0d exit syndromes differ from the decisions sent, %s", name,
                                                 b.syndrome_faults(f), f.cfg.describe()));
      check(corrected_faults(b, f) == 0, $sformatf("%s: %0d corrected-bit counts differ from the posteriors sent, %s",
                                                   name, corrected_faults(b, f), f.cfg.describe()));
    end
    for (int t = 0; t < f.cfg.L; t++)
      if (f.user[t][3] != f.flagged(t)) begin
        check(0, $sformatf("%s: CADENCE flag %0d on position %0d", name, f.user[t][3], t));
        break;
      end
    if (noiseless) begin
      int flagged = 0;
      check(b.decision_mismatches(f) == 0, $sformatf("%s: %0d decisions differ from the codeword", name, b.decision_mismatches(f)));
      foreach (f.user[t]) flagged += f.user[t][2];
      check(flagged == 0, $sformatf("%s: %0d positions flagged UNSAT", name, flagged));
    end
  endfunction

  // A noiseless codeword frame decodes to itself, checked through the counters
  function automatic void test_noiseless(int j, int q = 0, bit variant_a = 0);
    bench      b   = new(variant_a);
    dmg_cfg    set = new();
    sent_frame f;
    string     name;
    set.draw(40, 16, 32, q);
    set.J = j;
    name  = $sformatf("noiseless, J = %0d, Z = %0d, variant %s", j, set.Z, variant_a ? "A" : "B");
    b.reset();
    b.apply(set);
    b.run_bus();
    f = b.send(set, b.cycle + 3, 0);
    b.run_quiet();
    check_frame(b, f, name, 1);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_COUNTERS + 4 * CNT_CORRECTED);
    b.read(ADDR_COUNTERS + 4 * CNT_UNSAT);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.read(ADDR_COUNTERS + 4 * CNT_UNSAT_POS);
    b.run_bus();
    check(b.reads[0] == set.L, $sformatf("%s: CNT_POSITIONS %0d", name, b.reads[0]));
    check(b.reads[1] == 0, $sformatf("%s: CNT_CORRECTED %0d", name, b.reads[1]));
    check(b.reads[2] == 0, $sformatf("%s: CNT_UNSAT %0d", name, b.reads[2]));
    check(b.reads[3] == 0 && b.reads[4] == 0, $sformatf("%s: no cadence error, no UNSAT position", name));
    check_bench(b, name);
  endfunction

  // Two frames back to back with two contexts of one grid; line faults in the first
  function automatic void test_contexts(int round);
    bench      b      = new();
    dmg_cfg    first  = new();
    dmg_cfg    second = new();
    sent_frame f0;
    sent_frame f1;
    string     name = $sformatf("contexts %0d", round);
    int        unsat;
    int        flagged;

    first.draw(48, 16, 40);
    second.draw(48, 16, 40);
    first.J  = round == 2 ? 4 : 3;
    second.J = round == 0 ? 4 : 3;
    share_grid(second, first);

    b.reset();
    b.apply(first);
    b.run_bus();
    f0 = b.send(first, b.cycle + wide(1 + int'($urandom_range(5))), 1 + round % 2);
    f0.add_faults();
    f1 = b.send(second, f0.stop, 1 + (round + 1) % 2);
    f1.new_set = 1;

    // The second set is applied while the first frame streams
    b.run_until(f0.start + wide(2 * first.P));
    b.apply(second);
    b.run_quiet();

    check_frame(b, f0, {name, " first frame"}, 0);
    check_frame(b, f1, {name, " second frame"}, 0);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_IRQ_STATUS);
    b.read(ADDR_DEC_ACTIVE);
    b.read(ADDR_COUNTERS + 4 * CNT_UNSAT);
    b.read(ADDR_COUNTERS + 4 * CNT_UNSAT_POS);
    b.read(ADDR_DEC_ACTIVE_L);
    b.run_bus();
    check(b.reads[6] == (second.L | second.Z << 16), $sformatf("%s: DEC_ACTIVE_L %h", name, b.reads[6]));
    check(b.reads[0] == f0.faults.size(), $sformatf("%s: CNT_CADENCE %0d for %0d faults", name, b.reads[0], f0.faults.size()));
    check(b.reads[1] == first.L + second.L, $sformatf("%s: CNT_POSITIONS %0d", name, b.reads[1]));
    check(b.reads[2][1] && b.reads[2][5], $sformatf("%s: IRQ_STATUS %h", name, b.reads[2]));
    check(b.reads[3] == (second.W % 16 | second.I << 4 | second.T << 8 | second.W / 16 << 11 | second.J << 12 |
                         second.P << 16),
          $sformatf("%s: DEC_ACTIVE %h", name, b.reads[3]));

    // Counters against the records, UNSAT flags against the counts
    unsat   = 0;
    flagged = 0;
    for (int k = 0; k < b.model.num_records(); k++) begin
      unsat   += b.model.get_record(k).unsatisfied;
      flagged += b.model.get_record(k).user[2];
      if (b.model.get_record(k).user[2] != (b.model.get_record(k).unsatisfied != 0))
        check(0, $sformatf("%s: UNSAT flag against count", name));
    end
    check(b.reads[4] == unsat && b.reads[5] == flagged, $sformatf("%s: CNT_UNSAT %0d, CNT_UNSAT_POS %0d", name, b.reads[4], b.reads[5]));
    check_bench(b, name);
  endfunction

  // A W change while busy drops exactly the next frame of a gap-free link
  function automatic void test_reconfigure();
    bench      b     = new();
    dmg_cfg    first = new();
    dmg_cfg    other = new();
    sent_frame f0;
    sent_frame f1;
    sent_frame f2;

    first.draw(32, 16, 24);
    other.draw(32, 16, 24);
    other.W = first.W == 4 ? 5 : 4;
    while (other.code() != 0 && other.I > 1) other.I--;

    b.reset();
    b.apply(first);
    b.run_bus();
    f0 = b.send(first, b.cycle + 2, 1);
    f1 = b.send(first, f0.stop, 1);
    f1.emitted = 0;
    f2 = b.send(other, f1.stop, 1);
    b.run_until(f0.start + wide(3 * first.P));
    b.apply(other);
    b.read(ADDR_STATUS);
    b.run_quiet();

    check_frame(b, f0, "before the W change", 0);
    check_frame(b, f2, "after the W change", 0);
    b.read(ADDR_COUNTERS + 4 * CNT_RECON_DROP);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.read(ADDR_STATUS);
    b.run_bus();
    check(!b.reads[0][11] && b.reads[0][8], $sformatf("DEC_WAIT low and a set pending before the first drop, STATUS %h", b.reads[0]));
    check(b.reads[1] == 1, $sformatf("CNT_RECON_DROP %0d", b.reads[1]));
    check(b.reads[2] == 0, $sformatf("CNT_CADENCE %0d after a drop", b.reads[2]));
    check(b.reads[3][11:8] == 4'b0100, $sformatf("STATUS %h when quiet", b.reads[3]));
    check_bench(b, "reconfiguration");
  endfunction

  // A marked start of frame dropped for a W change with SYNC_SET = 1 claims
  // the pending set, and the next start of frame at idle takes it unmarked.
  // Round 1 replaces the set while the claim stands, round 2 clears SYNC_SET
  // and DEC_EN over an idle frame, and round 3 resets the idle decoder, so
  // the unmarked frame keeps the reset set.
  function automatic void test_sync_claim(int round);
    bench      b      = new();
    dmg_cfg    one    = small_set(6, 2, 18, 16);
    dmg_cfg    two    = small_set(4, 1, 20, 16);
    dmg_cfg    three  = small_set(5, 1, 24, 16);
    dmg_cfg    reset  = new();
    dmg_cfg    taken  = round == 1 ? three : round == 3 ? reset : two;
    string     name   = $sformatf("sync claim round %0d", round);
    sent_frame f0;
    sent_frame f1;
    sent_frame idle_frame;
    sent_frame f2;
    longint    next;

    reset.set_reset();
    b.reset();
    b.apply(one);
    b.run_bus();
    f0 = b.send(one, b.cycle + 1, 1);
    b.run_until(f0.start + wide(2 * one.P));
    b.write(ADDR_CTRL, 32'h5);
    b.apply(two);
    b.run_bus();

    // Marked first frame of the new set, before the decoder is idle
    f1 = b.send(two, f0.stop, 1);
    f1.new_set = 1;
    f1.emitted = 0;
    b.run_until(f1.start + 5);
    next = f1.stop;
    case (round)
      1: begin
        b.apply(three);
        b.run_bus();
      end
      2: begin
        b.write(ADDR_CTRL, 32'h0);
        b.run_bus();
        idle_frame = b.send(two, f1.stop, 1);
        idle_frame.emitted = 0;
        b.run_until(idle_frame.start + 5);
        b.write(ADDR_CTRL, 32'h5);
        b.run_bus();
        next = idle_frame.stop;
      end
      3: begin
        b.run_until(f0.stop + wide((one.W + 3) * one.P) + 2);
        b.reset();
        b.write(ADDR_CTRL, 32'h5);
        b.apply(two);
        b.run_bus();
      end
      default: ;
    endcase

    // Unmarked, at idle
    f2 = b.send(taken, next, 1);
    b.run_quiet();
    b.read(ADDR_COUNTERS + 4 * CNT_RECON_DROP);
    b.read(ADDR_STATUS);
    b.read(ADDR_DEC_ACTIVE);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.run_bus();
    check(b.reads[0] == (round == 3 ? 0 : 1), $sformatf("%s: CNT_RECON_DROP %0d", name, b.reads[0]));
    check(b.reads[1][8] == (round == 3), $sformatf("%s: STATUS %h, DEC_PENDING", name, b.reads[1]));
    check(b.reads[2][3:0] == 4'(taken.W) && b.reads[2][23:16] == 8'(taken.P),
          $sformatf("%s: DEC_ACTIVE %h, W %0d and P %0d expected", name, b.reads[2], taken.W, taken.P));
    check(b.reads[3] == 0, $sformatf("%s: CNT_CADENCE %0d", name, b.reads[3]));
    if (round != 3) check_frame(b, f0, {name, ", frame before the drop"}, 0);
    check_frame(b, f2, {name, ", frame at idle"}, 0);
    check_bench(b, name);
  endfunction

  // ---------------------------------------------------------------------------
  // Idle, reset and same-cycle rules
  // ---------------------------------------------------------------------------
  // Idle from cycle 0 of slot g_last + W + 3, and DEC_IDLE one cycle later; a
  // start of frame then opens a new grid
  function automatic void test_idle();
    bench      b   = new();
    dmg_cfg    set = small_set(4, 1, 20, 16);
    sent_frame f0;
    sent_frame f1;
    longint    idle_at;

    b.reset();
    b.apply(set);
    b.run_bus();
    f0      = b.send(set, b.cycle + 4, 1);
    idle_at = f0.start + wide((set.L - 1 + set.W + 3) * set.P);
    b.run_until(idle_at - 1);
    check(b.access_now(0, ADDR_STATUS) == 32'h0F0, "busy in the last cycle of slot g_last + W + 2");
    check(b.access_now(0, ADDR_STATUS) == 32'h0F0, "DEC_IDLE not yet set at cycle 0 of slot g_last + W + 3");
    check(b.access_now(0, ADDR_STATUS) == 32'h4F0, "DEC_IDLE set one cycle after it");
    f1 = b.send(set, b.cycle + 7, 2);
    b.run_quiet();
    check_frame(b, f0, "idle: first frame", 0);
    check_frame(b, f1, "idle: frame on a new grid", 0);
    check_bench(b, "idle");
  endfunction

  // Reset in mid-frame loses the frame; a start of frame and an access in the
  // first cycle after reset are taken
  function automatic void test_reset();
    bench      b         = new();
    dmg_cfg    set       = new();
    dmg_cfg    reset_set = new();
    sent_frame f0;
    sent_frame f1;
    set.draw(40, 16, 24);

    b.reset();
    b.apply(set);
    b.run_bus();
    f0 = b.send(set, b.cycle + 2, 1);
    b.run_until(f0.start + wide(set.W * set.P + 5));
    f0.stop    = b.cycle;
    f0.emitted = 0;
    b.reset(3);

    // The reset set is in force again
    f1 = b.send(reset_set, b.cycle, 1);
    check(b.access_now(0, ADDR_STATUS) == 32'h0, "an access phase in the first cycle after reset is ignored");
    check(b.access_now(0, ADDR_STATUS) == 32'h4FF, "STATUS in the second cycle after reset");
    b.run_quiet();
    check_frame(b, f1, "first frame after reset", 0);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.run_bus();
    check(b.reads[2] == f1.cfg.L && b.reads[3] == 0, $sformatf("counters after reset: %0d, %0d", b.reads[2], b.reads[3]));
    check_bench(b, "reset");
  endfunction

  // APPLY_DEC in the cycle of a start of frame
  function automatic void test_apply_race();
    bench      b     = new();
    dmg_cfg    one   = small_set(5, 2, 24, 16);
    dmg_cfg    two   = small_set(5, 1, 24, 17);
    dmg_cfg    three = small_set(5, 3, 24, 18);
    sent_frame f0;
    sent_frame f1;
    sent_frame f2;

    // Nothing pending before: the start of frame takes the set applied with it
    b.reset();
    b.shadow(one);
    b.run_bus();
    f0 = b.send(one, b.cycle, 1);
    void'(b.access_now(1, ADDR_COMMAND, 1));
    check(b.access_now(0, ADDR_STATUS) == 32'h5F0, "set pending and the decoder idle one cycle after the APPLY");
    check(b.access_now(0, ADDR_STATUS) == 32'h0F0, "set taken in its APPLY cycle, two cycles later");

    // A set pending before and one applied with the start of frame: the newer is taken
    b.apply(two);
    b.shadow(three);
    b.run_bus();
    f1 = b.send(three, f0.stop, 2);
    b.run_until(f1.start);
    void'(b.access_now(1, ADDR_COMMAND, 1));
    check(b.access_now(0, ADDR_STATUS) == 32'h1F0, "a set pending one cycle after the start of frame");
    check(b.access_now(0, ADDR_STATUS) == 32'h0F0, "nothing pending after the newer set is taken");
    f2 = b.send(three, f1.stop, 1);
    b.run_quiet();
    check_frame(b, f0, "taken with its APPLY", 0);
    check_frame(b, f1, "applied with the start of frame", 0);
    check_frame(b, f2, "kept after the take", 0);
    check_bench(b, "APPLY race");
  endfunction

  // A clearing write that lands with an event keeps the event
  function automatic void test_clear_race();
    bench      b   = new();
    dmg_cfg    set = small_set(4, 1, 16, 16);
    sent_frame f0;
    b.reset();
    b.apply(set);
    b.run_bus();
    f0 = b.send(set, b.cycle + 3, 1);
    f0.faults.push_back('{2, 4, FAULT_MISSING});
    f0.faults.push_back('{5, 9, FAULT_MISSING});
    f0.faults.push_back('{8, 0, FAULT_SOF});
    f0.faults.push_back('{set.L - 2, 3, FAULT_EXTRA});
    f0.faults.push_back('{set.L - 1, 0, FAULT_STRAY});

    b.run_until(f0.start + wide(2 * set.P + 4 + 1));
    void'(b.access_now(1, ADDR_IRQ_STATUS, 32'h3F));
    check(b.access_now(0, ADDR_IRQ_STATUS) == 32'h2, "CADENCE stays set through a W1C landing with it");
    void'(b.access_now(1, ADDR_IRQ_STATUS, 32'h2));
    check(b.access_now(0, ADDR_IRQ_STATUS) == 32'h0, "W1C clears CADENCE in a quiet cycle");
    b.run_until(f0.start + wide(5 * set.P + 9 + 2));
    void'(b.access_now(1, ADDR_COUNTERS + 4 * CNT_CADENCE, 0));
    check(b.access_now(0, ADDR_COUNTERS + 4 * CNT_CADENCE) == 1, "counter holds the increment landing with its clear");
    b.run_quiet();
    check(b.access_now(0, ADDR_COUNTERS + 4 * CNT_CADENCE) == 4, "three more cadence errors");
    check_frame(b, f0, "clear race", 0);
    check_bench(b, "clear race");
  endfunction

  // DEC_EN = 0 ignores a frame without counting, even behind a frame still in
  // flight; SYNC_SET waits for TUSER bit 1
  function automatic void test_enable_sync();
    bench      b   = new();
    dmg_cfg    one = small_set(6, 2, 18, 16);
    dmg_cfg    two = small_set(6, 1, 18, 20);
    sent_frame fa;
    sent_frame f0;
    sent_frame f1;
    sent_frame f2;
    b.reset();
    b.apply(one);
    b.run_bus();
    fa = b.send(one, b.cycle + 1, 1);
    b.run_until(fa.start + wide(3 * one.P));
    b.write(ADDR_CTRL, 0);
    b.run_bus();
    f0 = b.send(one, fa.stop, 1);
    f0.emitted = 0;
    b.run_until(f0.stop + 3);
    b.write(ADDR_CTRL, 32'h5);
    b.apply(two);
    b.run_bus();
    f1 = b.send(one, b.cycle + 1, 1);
    f2 = b.send(two, f1.stop, 1);
    f2.new_set = 1;
    b.run_until(f1.start + 5);
    b.read(ADDR_STATUS);
    b.run_quiet();
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_STATUS);
    b.run_bus();
    check(b.reads[0][8], "SYNC_SET keeps the set pending over a plain start of frame");
    check(b.reads[1] == 0, $sformatf("DEC_EN = 0 counts nothing, CNT_CADENCE %0d", b.reads[1]));
    check(b.reads[2] == fa.cfg.L + f1.cfg.L + two.L, $sformatf("CNT_POSITIONS %0d", b.reads[2]));
    check(!b.reads[3][8], "set taken by TUSER bit 1");
    check_frame(b, fa, "frame before DEC_EN = 0", 0);
    check_frame(b, f1, "before the marked frame", 0);
    check_frame(b, f2, "marked frame", 0);
    check_bench(b, "enable and sync");
  endfunction

  // Variant A: hard decisions of the information column, four beats a position
  function automatic void test_variant_a(int j);
    bench      b   = new(1);
    dmg_cfg    set = new();
    sent_frame f0;
    sent_frame f1;
    string     name = $sformatf("variant A, J = %0d", j);
    set.draw(40, 16, 24);
    set.J = j;
    b.reset();
    b.read(ADDR_PARAM);
    b.read(ADDR_CTRL);
    b.apply(set);
    b.run_bus();
    f0 = b.send(set, b.cycle + 2, 1);
    f0.add_faults();
    f1 = b.send(set, f0.stop, 0);
    b.run_quiet();
    check(b.reads[0] == (32'(M) | 32'h0100_0000 | param_fields(R_BUILD)), $sformatf("variant A PARAM reads %h", b.reads[0]));
    check(b.reads[1] == 32'h3, $sformatf("variant A CTRL reads %h", b.reads[1]));
    check_frame(b, f0, {name, ", faults"}, 0);
    check_frame(b, f1, {name, ", noiseless"}, 1);
    check_bench(b, name);
  endfunction

  // ---------------------------------------------------------------------------
  // Frames of both protographs back to back on one grid
  // ---------------------------------------------------------------------------
  // Each set is applied while the frame before it streams, so the window holds
  // row blocks of two protographs at every frame boundary
  function automatic void test_protographs(bit variant_a, int count);
    bench      b = new(variant_a);
    dmg_cfg    sets[];
    sent_frame sent[$];
    string     name = $sformatf("protographs back to back, variant %s", variant_a ? "A" : "B");
    int        positions = 0;

    sets = new[count];
    foreach (sets[n]) begin
      sets[n] = new();
      sets[n].draw(40, 16, 28);
      sets[n].J = (n % 4 == 0 || n % 4 == 3) ? 4 : 3;
      if (n > 0) share_grid(sets[n], sets[0]);
      positions += sets[n].L;
    end

    b.reset();
    b.apply(sets[0]);
    b.run_bus();
    sent.push_back(b.send(sets[0], b.cycle + 2, 1 + $urandom_range(1)));
    for (int n = 1; n < count; n++) begin
      sent.push_back(b.send(sets[n], sent[n - 1].stop, 1 + $urandom_range(1)));
      b.run_until(sent[n - 1].start + wide(2 * sets[n - 1].P));
      b.apply(sets[n]);
      b.run_bus();
      check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
    end
    b.run_quiet();

    foreach (sent[n]) check_frame(b, sent[n], $sformatf("%s, frame %0d", name, n), 0);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_COUNTERS + 4 * CNT_CADENCE);
    b.read(ADDR_DEC_ACTIVE);
    b.run_bus();
    check(b.reads[0] == positions, $sformatf("%s: CNT_POSITIONS %0d of %0d", name, b.reads[0], positions));
    check(b.reads[1] == 0, $sformatf("%s: CNT_CADENCE %0d", name, b.reads[1]));
    check(b.reads[2][14:12] == 3'(sets[count - 1].J), $sformatf("%s: DEC_ACTIVE %h", name, b.reads[2]));
    check_bench(b, name);
  endfunction

  // ---------------------------------------------------------------------------
  // P = 8: frames of Q = 1 and Q = 2 back to back on one grid
  // ---------------------------------------------------------------------------
  // Each Z has its own beats and tail cycles while W and P stay, so the window
  // holds row blocks of two sizes at each boundary and no frame is dropped
  function automatic void test_small_period(bit variant_a);
    bench      b = new(variant_a);
    dmg_cfg    sets[4];
    sent_frame sent[$];
    string     name = $sformatf("P = 8, Q = 1 and 2, variant %s", variant_a ? "A" : "B");
    int        positions = 0;

    foreach (sets[n]) begin
      sets[n] = small_set(4, 1, 8, 16 + $urandom_range(12), 1 + n % 2);
      sets[n].T = 1 + $urandom_range(T_MAX - 1);
      sets[n].J = 3 + n / 2;
      foreach (sets[n].shift[e, j, c]) sets[n].shift[e][j][c] = $urandom_range(sets[n].Z - 1);
      check(sets[n].code() == CODE_OK, $sformatf("%s: %s fits", name, sets[n].describe()));
      positions += sets[n].L;
    end

    b.reset();
    b.apply(sets[0]);
    b.run_bus();
    sent.push_back(b.send(sets[0], b.cycle + 2, 1));
    sent[0].add_faults();
    for (int n = 1; n < $size(sets); n++) begin
      sent.push_back(b.send(sets[n], sent[n - 1].stop, n % 2 ? 0 : 2));
      if (n == 2) sent[n].add_faults();
      b.run_until(sent[n - 1].start + 2 * sets[n - 1].P);
      b.apply(sets[n]);
      b.run_bus();
      check(b.cycle < sent[n].start, $sformatf("%s: set %0d applied before its frame", name, n));
    end
    b.run_quiet();

    foreach (sent[n]) check_frame(b, sent[n], $sformatf("%s, frame %0d, Z = %0d", name, n, sets[n].Z), n % 2 == 1);
    b.read(ADDR_COUNTERS + 4 * CNT_POSITIONS);
    b.read(ADDR_COUNTERS + 4 * CNT_RECON_DROP);
    b.read(ADDR_DEC_ACTIVE_L);
    b.run_bus();
    check(b.reads[0] == positions, $sformatf("%s: CNT_POSITIONS %0d of %0d", name, b.reads[0], positions));
    check(b.reads[1] == 0, $sformatf("%s: CNT_RECON_DROP %0d for a change of Z alone", name, b.reads[1]));
    check(b.reads[2] == (sets[3].L | sets[3].Z << 16), $sformatf("%s: DEC_ACTIVE_L %h", name, b.reads[2]));
    check_bench(b, name);
  endfunction

  // ---------------------------------------------------------------------------
  // Throughput: back-to-back frames at the densest schedule
  // ---------------------------------------------------------------------------
  function automatic void test_speed(int count);
    bench      b   = new();
    dmg_cfg    set = small_set(8, 2, 16, 64);
    sent_frame sent[$];
    longint    start;
    int        wrong = 0;
    b.reset();
    b.apply(set);
    b.run_bus();
    start = b.cycle + 1;
    for (int n = 0; n < count; n++) sent.push_back(b.send(set, start + wide(n * set.L * set.P), 1));
    b.run_quiet();
    foreach (sent[n]) begin
      void'(sent[n].decode());
      wrong += b.posterior_mismatches(sent[n]);
    end
    check(wrong == 0 && b.beat_errors == 0,
          $sformatf("%0d frames: %0d posteriors differ, %0d beat faults", count, wrong, b.beat_errors));
    $display("speed run: %0d frames of L = 64 at M = %0d, %0d cycles", count, M, b.cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Dump for the NumPy port
  // ---------------------------------------------------------------------------
  function automatic void write_dumps(string stem);
    dmg_cfg    set = new();
    sent_frame frame;
    set.draw(64, 16, 48);
    frame = new(set, 0);
    frame.fill(2);
    check(frame.decode() == 0, "dump frame decodes");
    check(dmg_engine::dump_channel({stem, ".channel"}, set, frame.llr) == 0, "channel dump written");
    check(dmg_engine::dump_posteriors({stem, ".posterior"}, set, frame.expected) == 0, "posterior dump written");
    check(dmg_code::dump_word({stem, ".word"}, set, frame.word) == 0, "codeword dump written");
  endfunction

  `include "dmg_model_selftest_encoder.svh"
  `include "dmg_model_selftest_pairs.svh"
  `include "dmg_model_selftest_es.svh"
  `include "dmg_model_selftest_punct.svh"

  function automatic void test_es_all();
    test_es_registers();
    test_es_encoder_active();
    test_es_engine();
    test_es_pair_flags();
    test_es_settle_rules();
    test_es_noise_free();
    test_es_wide();
    test_es_single();
    test_es_close_passes();
    test_es_erased();
    test_es_wrong_sign();
    test_es_window_slide(1);
    test_es_window_slide(2);
    test_es_mixed();
    test_es_single_pass();
    test_es_clear();
    test_es_random(6);
  endfunction

  initial begin
    int    seed;
    int    speed_frames;
    string stem;

    // Draws follow the simulator seed unless +seed=N is given
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("model self-test, M = %0d, seed %0d", M, seed);
    end else $display("model self-test, M = %0d, simulator seed", M);

    check(R_BUILD == dmg_pkg::R && W_MAX == dmg_pkg::W_MAX && NB == dmg_pkg::NB && D == dmg_pkg::D &&
          A == dmg_pkg::ISSUE_A && C == dmg_pkg::COMMIT_C && X == dmg_pkg::CAPTURE_X &&
          L_RESET == dmg_pkg::L_RESET && ENC_GAP == dmg_pkg::ENC_GAP && ENC_GAP + 1 == dmg_pkg::CHANGE_GAP &&
          F == dmg_pkg::ES_F,
          $sformatf("build constants: R = %0d, W_MAX = %0d in the model, R = %0d, W_MAX = %0d in the design package",
                    R_BUILD, W_MAX, dmg_pkg::R, dmg_pkg::W_MAX));

    if ($value$plusargs("speed=%d", speed_frames)) test_speed(speed_frames);
    else if ($test$plusargs("es_only")) test_es_all();
    else begin
      test_encoder(6);
      test_registers();
      test_refused_one();
      test_refused_two();
      test_pair_writeback();
      test_visibility();
      test_pair_schedule(5);
      test_pair_schedule(16);
      test_three_frames();
      test_other_rows();
      for (int q = 1; q <= 4; q++) begin
        test_noiseless(3 + q % 2, q, 0);
        test_noiseless(4 - q % 2, q, 1);
      end
      test_small_period(0);
      test_small_period(1);
      for (int round = 0; round < 3; round++) test_contexts(round);
      test_protographs(0, 5);
      test_protographs(1, 4);
      test_reconfigure();
      test_idle();
      test_reset();
      test_apply_race();
      test_clear_race();
      test_enable_sync();
      for (int round = 0; round < 4; round++) test_sync_claim(round);
      test_variant_a(4);
      test_variant_a(3);
      test_encoder_sets();
      test_encoder_start();
      test_encoder_gap(0);
      test_encoder_gap(1);
      test_encoder_wide_window();
      test_encoder_errors();
      test_encoder_protographs();
      test_encoder_enable_reset();
      test_encoder_small_period();
      test_es_all();
      test_puncturing();
      if ($value$plusargs("dump=%s", stem)) write_dumps(stem);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
