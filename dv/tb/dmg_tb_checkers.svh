// =============================================================================
// dmg_tb_checkers.svh : model scoreboard, latency checker and coverage
// =============================================================================

// -----------------------------------------------------------------------------
// Coverage
// -----------------------------------------------------------------------------
class dmg_tb_coverage;
  // Frame edges and J changes
  localparam int EDGE_BLOCK_0    = 0;
  localparam int EDGE_BLOCK_1    = 1;
  localparam int EDGE_BLOCK_2    = 2;
  localparam int EDGE_LAST_INFO  = 3;
  localparam int EDGE_FIRST_TAIL = 4;
  localparam int EDGE_LAST_TAIL  = 5;
  localparam int CHANGE_DOWN     = 43;
  localparam int CHANGE_UP       = 34;

  covergroup cg_set with function sample(int t, int w, int i, int p, int l, int kind);
    cp_t: coverpoint t {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
    cp_w: coverpoint w {
      bins values[] = {[4:8]};
    }
    cp_i: coverpoint i {
      bins values[] = {[1:8]};
    }
    cp_p: coverpoint p {
      bins least  = {16};
      bins next   = {17};
      bins short_ = {[18:31]};
      bins middle = {[32:63]};
      bins long_  = {[64:255]};
    }
    cp_l: coverpoint l {
      bins least  = {16};
      bins short_ = {[17:63]};
      bins middle = {[64:127]};
      bins long_  = {[128:511]};
      bins most   = {512};
    }
    cp_table: coverpoint kind {
      bins random  = {TABLE_RANDOM};
      bins zero    = {TABLE_ZERO};
      bins top     = {TABLE_TOP};
      bins equal   = {TABLE_EQUAL};
      bins shipped = {TABLE_SHIPPED};
    }
    t_by_table: cross cp_t, cp_table;
  endgroup

  covergroup cg_frame with function sample(int data, int fate, bit new_set);
    cp_data: coverpoint data {
      bins noisy     = {DATA_NOISY};
      bins codeword  = {DATA_CODEWORD};
      bins random    = {DATA_RANDOM};
      bins zero      = {DATA_ZERO};
      bins saturated = {DATA_SATURATED};
    }
    cp_fate: coverpoint fate {
      bins accepted        = {FATE_ACCEPTED};
      bins dropped_cadence = {FATE_DROPPED_CADENCE};
      bins dropped_recon   = {FATE_DROPPED_RECON};
      bins ignored         = {FATE_IGNORED};
    }
    cp_new_set: coverpoint new_set;
  endgroup

  covergroup cg_error with function sample(int kind);
    cp_kind: coverpoint kind {
      bins missing_beat   = {ERR_MISSING_BEAT};
      bins missing_sof    = {ERR_MISSING_SOF};
      bins extra_beat     = {ERR_EXTRA_BEAT};
      bins tail_early     = {ERR_TAIL_EARLY};
      bins sof_inside     = {ERR_SOF_INSIDE};
      bins sof_off_grid   = {ERR_SOF_OFF_GRID};
      bins tlast_early    = {ERR_TLAST_EARLY};
      bins tlast_missing  = {ERR_TLAST_MISSING};
      bins late_last_beat = {ERR_LATE_LAST_BEAT};
      bins stray_before   = {ERR_STRAY_BEFORE};
    }
  endgroup

  covergroup cg_output with function sample(bit tail, bit unsat, bit cadence, bit first);
    cp_tail:       coverpoint tail;
    cp_unsat:      coverpoint unsat;
    cp_cadence:    coverpoint cadence;
    cp_first:      coverpoint first;
    tail_by_unsat: cross cp_tail, cp_unsat;
  endgroup

  covergroup cg_reset with function sample(bit traffic);
    cp_traffic: coverpoint traffic {
      bins idle    = {0};
      bins traffic = {1};
    }
  endgroup

  covergroup cg_code with function sample(int code);
    cp_code: coverpoint code {
      bins values[] = {[0:12]};
      bins none     = {15};
    }
  endgroup

  // Variant A information input and coded output
  covergroup cg_pause with function sample(bit within_frame, bit paused);
    cp_place: coverpoint within_frame {
      bins between = {0};
      bins inner   = {1};
    }
    cp_paused:      coverpoint paused;
    place_by_pause: cross cp_place, cp_paused;
  endgroup

  covergroup cg_info with function sample(int tlast_case, bit late, bit late_last, bit new_set);
    cp_tlast: coverpoint tlast_case {
      bins due     = {0};
      bins early   = {1};
      bins missing = {2};
    }
    cp_late:      coverpoint late;
    cp_late_last: coverpoint late_last {
      bins honoured = {1};
    }
    cp_new_set:   coverpoint new_set;
  endgroup

  // Protograph of every frame the decoder accepts, and its period
  covergroup cg_j with function sample(int j, int t);
    cp_j: coverpoint j {
      bins three = {3};
      bins four  = {4};
    }
    cp_t: coverpoint t {
      bins values[] = {[1:4]};
    }
    j_by_t: cross cp_j, cp_t;
  endgroup

  // Output positions at the frame edges: the first row blocks, the last
  // information position L-J and the first and last tail positions
  covergroup cg_j_edge with function sample(int j, int edge_kind);
    cp_j: coverpoint j {
      bins three = {3};
      bins four  = {4};
    }
    cp_edge: coverpoint edge_kind {
      bins block_0    = {EDGE_BLOCK_0};
      bins block_1    = {EDGE_BLOCK_1};
      bins block_2    = {EDGE_BLOCK_2};
      bins last_info  = {EDGE_LAST_INFO};
      bins first_tail = {EDGE_FIRST_TAIL};
      bins last_tail  = {EDGE_LAST_TAIL};
    }
    j_by_edge: cross cp_j, cp_edge;
  endgroup

  // A J change between two frames of the decoder (line) or the encoder
  // (coded output), back to back or with a gap
  covergroup cg_j_change with function sample(int side, int change, bit back_to_back);
    cp_side: coverpoint side {
      bins decoder = {0};
      bins encoder = {1};
    }
    cp_change: coverpoint change {
      bins down = {CHANGE_DOWN};
      bins up   = {CHANGE_UP};
    }
    cp_adjacent: coverpoint back_to_back {
      bins gap          = {0};
      bins back_to_back = {1};
    }
    side_by_change:     cross cp_side, cp_change;
    change_by_adjacent: cross cp_change, cp_adjacent;
  endgroup

  // Circulant size of every frame the decoder accepts, by period
  covergroup cg_z with function sample(int q, int p);
    cp_q: coverpoint q {
      bins values[] = {[1:4]};
    }
    cp_p: coverpoint p {
      bins least  = {8};
      bins short_ = {[9:15]};
      bins full   = {16};
      bins long_  = {[17:255]};
    }
    q_by_p: cross cp_q, cp_p;
  endgroup

  // A Z change between two frames of the decoder or the encoder
  covergroup cg_z_change with function sample(int side, bit up, bit back_to_back);
    cp_side: coverpoint side {
      bins decoder = {0};
      bins encoder = {1};
    }
    cp_up: coverpoint up {
      bins down = {0};
      bins up   = {1};
    }
    cp_adjacent: coverpoint back_to_back {
      bins gap          = {0};
      bins back_to_back = {1};
    }
    side_by_up:     cross cp_side, cp_up;
    up_by_adjacent: cross cp_up, cp_adjacent;
  endgroup

  // Row blocks of one issue step with two row processors
  localparam int PAIR_ONE     = 1;
  localparam int PAIR_TWO     = 2;
  localparam int PAIR_SHARED  = 3;

  // An issue step of a pair: one row block (a bubble or the idle processor
  // of an odd W beside it), two of different frames, or two of one frame,
  // which share the posteriors of up to three positions
  covergroup cg_pair with function sample(int pair_kind, bit odd_w);
    cp_pair: coverpoint pair_kind {
      bins one_block  = {PAIR_ONE};
      bins two_frames = {PAIR_TWO};
      bins shared     = {PAIR_SHARED};
    }
    cp_odd: coverpoint odd_w {
      bins even = {0};
      bins odd  = {1};
    }
  endgroup

  // Frames with positions between arrival and output, one context each
  covergroup cg_context with function sample(int frames);
    cp_frames: coverpoint frames {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
    }
  endgroup

  // Window of every frame the decoder accepts
  covergroup cg_wide with function sample(int w);
    cp_w: coverpoint w {
      bins narrow = {[4:8]};
      bins wide   = {[9:15]};
      bins widest = {16};
    }
  endgroup

  // Early stopping, from the model's issues and settled-bit events
  localparam int ES_GAIN         = 1;
  localparam int ES_FIRST_SKIPS  = 2;
  localparam int ES_SECOND_SKIPS = 3;
  localparam int ES_LOST_READ    = 4;
  localparam int ES_LOST_CHANGED = 5;
  localparam int ES_LOST_ZERO    = 6;
  localparam int ES_REFUSED      = 7;
  localparam int ES_ENTERING     = 8;

  // Pass of every skipped issue within the passes of its frame
  localparam int ES_PASS_FIRST  = 0;
  localparam int ES_PASS_MIDDLE = 1;
  localparam int ES_PASS_LAST   = 2;
  localparam int ES_PASS_SINGLE = 3;

  static function int pass_place(int pass, int iterations);
    if (iterations == 1) return ES_PASS_SINGLE;
    if (pass == 0) return ES_PASS_FIRST;
    return pass == iterations - 1 ? ES_PASS_LAST : ES_PASS_MIDDLE;
  endfunction

  covergroup cg_es_pass with function sample(int place);
    cp_place: coverpoint place {
      bins first       = {ES_PASS_FIRST};
      bins middle      = {ES_PASS_MIDDLE};
      bins last        = {ES_PASS_LAST};
      bins single_pass = {ES_PASS_SINGLE};
    }
  endgroup

  // A bit gained, a bit lost to an unsatisfied read, to a changed hard
  // decision and to a write of exactly 0, a skip refused by the pending
  // term, a step of a pair in which processor 0 or processor 1 skips while
  // the other issues, and the first visit of the entering row block at
  // W = W_MAX
  covergroup cg_es with function sample(int kind);
    cp_kind: coverpoint kind {
      bins gain         = {ES_GAIN};
      bins first_skips  = {ES_FIRST_SKIPS};
      bins second_skips = {ES_SECOND_SKIPS};
      bins lost_read    = {ES_LOST_READ};
      bins lost_changed = {ES_LOST_CHANGED};
      bins lost_zero    = {ES_LOST_ZERO};
      bins refused      = {ES_REFUSED};
      bins entering     = {ES_ENTERING};
    }
  endgroup

  // A position with at least one punctured parity beat, by phase t mod 4
  // and for a tail position
  covergroup cg_punct with function sample(int phase, bit tail);
    cp_phase: coverpoint phase {
      bins values[] = {[0:3]};
    }
    cp_tail: coverpoint tail {
      bins body = {0};
      bins tail = {1};
    }
  endgroup

  // Mask changes between frames the decoder accepts
  localparam int MASKS_SAME     = 0;
  localparam int MASKS_GAP      = 1;
  localparam int MASKS_BOUNDARY = 2;

  // Every accepted frame: P below 4Q, and its masks against those of the
  // frame before, changed after a gap or back to back at the frame boundary
  covergroup cg_punct_frame with function sample(bit short_p, int change);
    cp_short: coverpoint short_p {
      bins full     = {0};
      bins below_4q = {1};
    }
    cp_change: coverpoint change {
      bins same     = {MASKS_SAME};
      bins gap      = {MASKS_GAP};
      bins boundary = {MASKS_BOUNDARY};
    }
  endgroup

  function new();
    cg_punct       = new();
    cg_punct_frame = new();
    cg_es_pass  = new();
    cg_es       = new();
    cg_pair     = new();
    cg_context  = new();
    cg_wide     = new();
    cg_z        = new();
    cg_z_change = new();
    cg_j        = new();
    cg_j_edge   = new();
    cg_j_change = new();
    cg_pause  = new();
    cg_info   = new();
    cg_set    = new();
    cg_frame  = new();
    cg_error  = new();
    cg_output = new();
    cg_reset  = new();
    cg_code   = new();
  endfunction

  function void sample_set(dmg_tb_set set);
    cg_set.sample(set.T, set.W, set.I, set.P, set.L, int'(set.kind));
  endfunction

  function void sample_frame(dmg_tb_frame frame);
    cg_frame.sample(int'(frame.data), int'(frame.fate), frame.new_set);
  endfunction

  // Frame edge of position t of a frame of length L at protograph j
  function void sample_edge(int j, int t, int L);
    int edge_kind = -1;
    if (t <= 2) edge_kind = t;
    else if (t == L - j) edge_kind = EDGE_LAST_INFO;
    else if (t == L - j + 1) edge_kind = EDGE_FIRST_TAIL;
    else if (t == L - 1) edge_kind = EDGE_LAST_TAIL;
    if (edge_kind >= 0) cg_j_edge.sample(j, edge_kind);
  endfunction

  function void sample_change(int side, int from, int to, bit back_to_back);
    if (from != to) cg_j_change.sample(side, 10 * from + to, back_to_back);
  endfunction

  function void sample_z_change(int side, int from, int to, bit back_to_back);
    if (from != to) cg_z_change.sample(side, to > from, back_to_back);
  endfunction

  function void sample_error(error_kind_e kind);
    cg_error.sample(int'(kind));
  endfunction

  // A late beat that carries the frame's TLAST is honoured though discarded
  function void sample_info(dmg_tb_info_frame frame);
    int  tlast_case = frame.early_position >= 0 ? 1 : (frame.extra_beats >= 0 ? 2 : 0);
    bit  late_last  = 0;
    if (frame.early_position >= 0)
      late_last = frame.accepted[frame.early_position][frame.early_beat] > frame.cutoff(frame.early_position);
    cg_info.sample(tlast_case, frame.late_beats() > 0, late_last, frame.new_set);
  endfunction

  // Issue steps and frames in flight of the slot whose target is the
  // position now leaving, from the positions that arrived on its grid
  function void sample_window(dmg_tb_record target, const ref dmg_tb_record due[$]);
    dmg_tb_record block[];
    int           seen[int];
    longint       start = target.reference - (target.tail ? longint'(tail_beat(target.Q)) : 0);
    int           most  = target.I;
    bit           kinds[4];

    block    = new[target.W];
    block[0] = target;
    seen[target.frame] = 1;
    foreach (due[n]) begin
      longint offset = due[n].reference - (due[n].tail ? longint'(tail_beat(due[n].Q)) : 0) - start;
      seen[due[n].frame] = 1;
      if (offset > 0 && offset % target.P == 0 && offset / target.P < target.W) begin
        block[offset / target.P] = due[n];
        if (due[n].I > most) most = due[n].I;
      end
    end
    cg_context.sample(seen.num());

    if (BUILD_R < 2) return;
    for (int i = 0; i < most; i++) begin
      for (int k = 0; k < target.W; k += BUILD_R) begin
        bit first  = block[k] != null && i < block[k].I;
        bit second = k + 1 < target.W && block[k + 1] != null && i < block[k + 1].I;
        if (first && second) kinds[block[k].frame == block[k + 1].frame ? PAIR_SHARED : PAIR_TWO] = 1;
        else if (first || second) kinds[PAIR_ONE] = 1;
      end
    end
    for (int kind = PAIR_ONE; kind <= PAIR_SHARED; kind++)
      if (kinds[kind]) cg_pair.sample(kind, target.W % 2);
  endfunction

  function void report();
    $display("coverage: sets %0.1f%%, frames %0.1f%%, errors %0.1f%%, outputs %0.1f%%, resets %0.1f%%, codes %0.1f%%",
             cg_set.get_coverage(), cg_frame.get_coverage(), cg_error.get_coverage(),
             cg_output.get_coverage(), cg_reset.get_coverage(), cg_code.get_coverage());
    $display("coverage: protographs %0.1f%%, frame edges %0.1f%%, protograph changes %0.1f%%",
             cg_j.get_coverage(), cg_j_edge.get_coverage(), cg_j_change.get_coverage());
    $display("coverage: circulant sizes %0.1f%%, circulant size changes %0.1f%%", cg_z.get_coverage(),
             cg_z_change.get_coverage());
    $display("coverage: pairs %0.1f%%, contexts %0.1f%%, windows %0.1f%%", cg_pair.get_coverage(),
             cg_context.get_coverage(), cg_wide.get_coverage());
    $display("coverage: passes of skips %0.1f%%, early-stopping events %0.1f%%", cg_es_pass.get_coverage(),
             cg_es.get_coverage());
    $display("coverage: punctured positions %0.1f%%, punctured frames %0.1f%%", cg_punct.get_coverage(),
             cg_punct_frame.get_coverage());
    if (VARIANT_A)
      $display("coverage: information pauses %0.1f%%, information frames %0.1f%%", cg_pause.get_coverage(),
               cg_info.get_coverage());
  endfunction
endclass

// -----------------------------------------------------------------------------
// Latency checker
// -----------------------------------------------------------------------------
// Works from what the line driver sent and the slot timing alone:
// every accepted position leaves once, in order, (W+2)*P cycles after its
// reference cycle, with the flags its frame and errors call for.
class dmg_tb_latency;
  virtual dmg_ctl_if              ctl;
  virtual dmg_out_if #(OUT_WIDTH) out;
  dmg_tb_coverage                 coverage;

  dmg_tb_record                   due[$];
  dmg_tb_record                   running;
  int                             beat;
  int                             length;

  longint                         sent;
  longint                         emitted;
  longint                         emitted_since_clear;
  longint                         last_first_beat;
  longint                         lost;
  longint                         latency_min = -1;
  longint                         latency_max = -1;

  function new(virtual dmg_ctl_if ctl, virtual dmg_out_if #(OUT_WIDTH) out);
    this.ctl = ctl;
    this.out = out;
  endfunction

  function void push(dmg_tb_record position);
    due.push_back(position);
    sent++;
  endfunction

  function bit quiet();
    return due.size() == 0 && running == null;
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      step(now());
    end
  endtask

  function void step(longint cycle);
    bit       valid = out.tvalid === 1'b1;
    bit [3:0] user  = out.tuser;
    bit       last  = out.tlast === 1'b1;
    longint   delay;

    if (ctl.rst_n !== 1'b1) begin
      lost += due.size() + (running != null);
      due.delete();
      running             = null;
      emitted_since_clear = 0;
      return;
    end

    // Beats after the first
    if (running != null) begin
      beat++;
      if (!valid) begin
        dmg_tb_log::fail($sformatf("%s: beat %0d missing", running.describe(), beat));
        running = null;
      end else begin
        bit final_beat = beat == length - 1;
        dmg_tb_log::check(last == (final_beat && running.t == running.L - 1),
                          $sformatf("%s: TLAST %0b on beat %0d", running.describe(), last, beat));
        if (final_beat) running = null;
        return;
      end
    end

    // First beat of a position
    if (valid) begin
      if (due.size() == 0) begin
        dmg_tb_log::fail($sformatf("output position at cycle %0d that no accepted frame sent", cycle));
        return;
      end
      running = due.pop_front();
      last_first_beat = cycle;
      emitted++;
      emitted_since_clear++;
      beat   = 0;
      length = running.out_length();
      out.quarters = 3'(running.Q);
      out.beats    = 5'(length);
      delay  = cycle - running.reference;
      if (latency_min < 0 || delay < latency_min) latency_min = delay;
      if (delay > latency_max) latency_max = delay;
      dmg_tb_log::check(cycle == running.due(),
                        $sformatf("%s: first beat at cycle %0d, due at cycle %0d (latency %0d, expected %0d)",
                                  running.describe(), cycle, running.due(), delay,
                                  running.due() - running.reference));
      dmg_tb_log::check(user[0] == (running.t == 0) && user[1] == running.tail && user[3] == running.flag,
                        $sformatf("%s: TUSER %4b, expected SOF %0b TAIL %0b CADENCE %0b",
                                  running.describe(), user, running.t == 0, running.tail, running.flag));
      if (coverage != null) begin
        coverage.cg_output.sample(running.tail, user[2], user[3], running.t == 0);
        coverage.sample_edge(running.J, running.t, running.L);
        coverage.sample_window(running, due);
      end
      if (length == 1) running = null;
      return;
    end

    // A position that did not come out
    if (due.size() > 0 && due[0].due() < cycle) begin
      dmg_tb_log::fail($sformatf("%s: due at cycle %0d, not emitted", due[0].describe(), due[0].due()));
      void'(due.pop_front());
    end
  endfunction

  function string figures();
    return $sformatf("positions sent %0d, emitted %0d, lost in reset %0d, latency min %0d max %0d",
                     sent, emitted, lost, latency_min, latency_max);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Model scoreboard
// -----------------------------------------------------------------------------
// Feeds the reference model every port value of every cycle and compares
// every output, irq and the read data of every access exactly. Output
// expectations of cycle n come from the model step that ends cycle n-1, read
// data of an access from the step of its own cycle.
class dmg_tb_scoreboard;
  dmg_model                         model;
  virtual dmg_ctl_if                ctl;
  virtual dmg_line_if #(LANES)      line;
  virtual dmg_apb_if                apb;
  virtual dmg_out_if #(OUT_WIDTH)   out;
`ifdef DMG_VARIANT_A
  virtual dmg_info_if #(HARD_LANES) info;
  virtual dmg_coded_if #(LANES)     coded;
`endif

  bit                               primed;
  longint                           idle_run;
  longint                           cycles;
  longint                           accesses;
  longint                           beats;

  // Expectation for the running cycle
  bit                               exp_valid;
  bit [OUT_WIDTH-1:0]               exp_data;
  bit [3:0]                         exp_user;
  bit                               exp_last;
  bit                               exp_irq;
  bit                               exp_info_ready;
  bit                               exp_coded_valid;
  bit [LANES-1:0]                   exp_coded_data;
  bit [1:0]                         exp_coded_user;
  bit                               exp_coded_last;

  function new(virtual dmg_ctl_if ctl, virtual dmg_line_if #(LANES) line, virtual dmg_apb_if apb,
               virtual dmg_out_if #(OUT_WIDTH) out);
    this.ctl  = ctl;
    this.line = line;
    this.apb  = apb;
    this.out  = out;
    model     = new(VARIANT_A);
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      step();
    end
  endtask

  function string lanes(logic [OUT_WIDTH-1:0] seen, bit [OUT_WIDTH-1:0] expected);
    string text  = "";
    int    shown = 0;
`ifdef DMG_VARIANT_A
    for (int i = 0; i < OUT_WIDTH && shown < 8; i++) begin
      if (seen[i] !== expected[i]) begin
        text = {text, $sformatf(" lane %0d expected %0d seen %b;", i, expected[i], seen[i])};
        shown++;
      end
    end
`else
    for (int i = 0; i < LANES && shown < 8; i++) begin
      if (seen[8 * i +: 8] !== expected[8 * i +: 8]) begin
        text = {text, $sformatf(" lane %0d expected %0d seen %0d;", i, $signed(expected[8 * i +: 8]),
                                $signed(seen[8 * i +: 8]))};
        shown++;
      end
    end
`endif
    return text;
  endfunction

  function void step();
    bit                   rst_n      = ctl.rst_n === 1'b1;
    logic                 valid      = out.tvalid;
    logic [OUT_WIDTH-1:0] data       = out.tdata;
    logic [3:0]           user       = out.tuser;
    logic                 last       = out.tlast;
    logic                 irq        = ctl.irq;
    bit                   ok         = 1;
    bit [HARD_LANES-1:0]  info_data  = '0;
    bit                   info_valid = 1'b0;
    bit                   info_last  = 1'b0;
    bit                   access;

    cycles++;

    // Outputs of this cycle
    if (!rst_n) begin
      if (valid !== 1'b0 || irq !== 1'b0) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("in reset: output valid %b irq %b, both must be low", valid, irq));
      end
`ifdef DMG_VARIANT_A
      if (coded.tvalid !== 1'b0 || info.tready !== 1'b0) begin
        ok = 0;
        dmg_tb_log::fail("in reset: coded valid or information ready high");
      end
`endif
    end else if (primed) begin
      if (valid !== exp_valid ||
          (exp_valid && (user !== exp_user || last !== exp_last || data !== exp_data))) begin
        ok = 0;
        dmg_tb_log::fail($sformatf({"decoder output mismatch\n    expected valid %0b user %4b last %0b data %h",
                                    "\n    seen     valid %b user %4b last %b data %h\n   %s"},
                                   exp_valid, exp_user, exp_last, exp_data, valid, user, last, data,
                                   lanes(data, exp_data)));
      end
      if (irq !== exp_irq) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("irq %b at cycle %0d, expected %0b", irq, now(), exp_irq));
      end
`ifdef DMG_VARIANT_A
      if (info.tready !== exp_info_ready) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("s_info_tready %b, expected %0b", info.tready, exp_info_ready));
      end
      // TDATA, TUSER and TLAST of the coded output are zero while TVALID is low
      if (coded.tvalid !== exp_coded_valid || coded.tdata !== exp_coded_data ||
          coded.tuser !== exp_coded_user || coded.tlast !== exp_coded_last) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("coded output mismatch: expected valid %0b user %b last %0b data %h, seen valid %b user %b last %b data %h",
                                   exp_coded_valid, exp_coded_user, exp_coded_last, exp_coded_data,
                                   coded.tvalid, coded.tuser, coded.tlast, coded.tdata));
      end
`endif
      if (exp_valid) beats++;
    end

`ifdef DMG_VARIANT_A
    info_valid = info.tvalid;
    info_data  = info.tdata;
    info_last  = info.tlast;
`endif

    // Model step with the inputs of this cycle
    model.tick(rst_n, line.tvalid, line.tdata, line.tuser, line.tlast,
               apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb,
               info_valid, info_data, info_last);

    // Read data and error of an access phase
    access = apb.psel === 1'b1 && apb.penable === 1'b1;
    if (apb.pready !== 1'b1) begin
      ok = 0;
      dmg_tb_log::fail($sformatf("PREADY %b, it is always high", apb.pready));
    end
    if (access) begin
      accesses++;
      if (apb.prdata !== model.exp_prdata || apb.pslverr !== model.exp_pslverr) begin
        ok = 0;
        dmg_tb_log::fail($sformatf("APB %s 0x%03h at cycle %0d: PRDATA 0x%h PSLVERR %b, expected 0x%08h PSLVERR %0b",
                                   apb.pwrite ? "write" : "read", apb.paddr, now(), apb.prdata, apb.pslverr,
                                   model.exp_prdata, model.exp_pslverr));
      end
    end
    if (ok) dmg_tb_log::passed++;
    idle_run = (!rst_n || model.idle) ? idle_run + 1 : 0;

    // Expectation of the next cycle
`ifdef DMG_VARIANT_A
    exp_valid       = model.exp_hard_valid;
    exp_data        = model.exp_hard_data;
    exp_user        = model.exp_hard_user;
    exp_last        = model.exp_hard_last;
    exp_info_ready  = model.exp_info_ready;
    exp_coded_valid = model.exp_coded_valid;
    exp_coded_data  = model.exp_coded_data;
    exp_coded_user  = model.exp_coded_user;
    exp_coded_last  = model.exp_coded_last;
`else
    exp_valid       = model.exp_soft_valid;
    exp_data        = model.exp_soft_data;
    exp_user        = model.exp_soft_user;
    exp_last        = model.exp_soft_last;
`endif
    exp_irq         = model.exp_irq;
    primed          = 1;
  endfunction
endclass
