// =============================================================================
// dmg_tb_es.svh : early-stopping skip plan and issue checks
// =============================================================================

// -----------------------------------------------------------------------------
// Model counts and events
// -----------------------------------------------------------------------------
// Every read of the model's early-stopping state goes through here
class dmg_tb_es_model;
  static function longint valid_issues(dmg_model model, int p);
    return model.processor_issued[p];
  endfunction

  static function longint skipped(dmg_model model);
    return model.total_skipped;
  endfunction

  static function longint frame_skipped(dmg_model model, int frame);
    return model.skipped_of(frame);
  endfunction

  static function longint frame_issued(dmg_model model, int frame);
    return model.issued_of(frame);
  endfunction

  // Processors that skipped and issued in the cycle the model last ticked
  static function bit [1:0] step_skipped(dmg_model model);
    return 2'(model.step_skipped);
  endfunction

  static function bit [1:0] step_issued(dmg_model model);
    return 2'(model.step_issued);
  endfunction

  static function int events(dmg_model model);
    return model.num_es_events();
  endfunction

  static function dmg_es_event event_at(dmg_model model, int k);
    return model.get_es_event(k);
  endfunction

  // Cover kind of an event of the settled bits, -1 for the others
  static function int event_kind(dmg_es_event one);
    case (one.kind)
      ES_GAIN:         return dmg_tb_coverage::ES_GAIN;
      ES_LOST_READ:    return dmg_tb_coverage::ES_LOST_READ;
      ES_LOST_CHANGED: return one.zero ? dmg_tb_coverage::ES_LOST_ZERO : dmg_tb_coverage::ES_LOST_CHANGED;
      ES_REFUSED:      return dmg_tb_coverage::ES_REFUSED;
      default:         return -1;
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Skip plan
// -----------------------------------------------------------------------------
// Every issue of the grid from the slot timing, and for traffic in which no
// visit disturbs, whether it is skipped, apart from the model. A frame of
// codeword or saturated data without errors never disturbs, because every
// read satisfies its checks and no update moves a posterior across 0. Once a
// frame that can disturb has entered a grid that holds a row block of ES = 1,
// the plan of that grid is inexact, and its skips are compared with the
// model alone. The schedule itself stays exact.
class dmg_tb_es_plan;
  typedef struct {
    longint cycle;
    int     processor;
    longint row;
    int     pass;
    int     index;
    int     frame;
    int     position;
    int     iterations;
    int     width;
    bit     known;
    bit     skip;
  } issue_t;

  // Row blocks of the current grid by slot index
  int     row_frame[longint];
  int     row_first[longint];
  int     row_es[longint];
  int     row_iterations[longint];
  bit     row_clean[longint];

  bit     grid_valid;
  longint grid_base;
  int     grid_w;
  int     grid_p;
  longint next_slot;
  longint last_row;
  bit     tainted;
  bit     grid_inexact;

  // Visits by cycle, flags of own visits by row block, reconfiguration drops
  longint visit_rows[longint][$];
  longint gains[longint][$];
  longint drops[$];

  // Issues not yet sampled, by cycle
  issue_t due[longint][$];

  // Frames that the test altered so that a visit can disturb
  bit     unclean[int];

  // Row processors of the build until CAPABILITY is read
  int     rows = BUILD_R;

  // A frame of ES = 1 accepted since the reset
  bit     es_seen;

  // Since the last clear of the expectations
  bit     exact = 1;
  longint skipped;
  longint skipped_by[2];
  longint valid_by[2];
  longint refused;
  longint skip_cycles[$];

  // Skips of each frame and of each of its row blocks, by frame id
  longint frame_skipped[int];
  bit     frame_exact[int];
  int     row_skips[int][int];

  // Steps of a pair in which one processor skips and the other issues
  bit     first_skips;
  bit     second_skips;

  // Slots cut off by a reset never ran, and the counters start from zero
  function void on_reset();
    grid_valid = 0;
    es_seen    = 0;
    due.delete();
    clear();
  endfunction

  function void clear();
    exact    = 1;
    skipped  = 0;
    refused  = 0;
    foreach (skipped_by[p]) skipped_by[p] = 0;
    foreach (valid_by[p]) valid_by[p] = 0;
    skip_cycles.delete();
  endfunction

  // A punctured beat enters as 0, so its row blocks read unsatisfied at first
  function bit clean_frame(dmg_tb_frame frame);
    return frame.data inside {DATA_CODEWORD, DATA_SATURATED} && frame.errors.size() == 0 && !frame.held_zero &&
           !frame.set.punctured() &&
           frame.zero_parity.num() == 0 && !unclean.exists(frame.id);
  endfunction

  // A frame accepted on the grid whose slot 0 starts at base. A frame that
  // starts a new grid ends the slots of the old one first.
  function void accepted(dmg_tb_frame frame, longint base, int first_slot, bit new_grid);
    if (new_grid || !grid_valid) begin
      finish_grid();
      row_frame.delete();
      row_first.delete();
      row_es.delete();
      row_iterations.delete();
      row_clean.delete();
      visit_rows.delete();
      gains.delete();
      drops.delete();
      grid_valid   = 1;
      grid_base    = base;
      grid_w       = frame.set.W;
      grid_p       = frame.set.P;
      next_slot    = 0;
      last_row     = -1;
      tainted      = 0;
      grid_inexact = 0;
    end
    frame_skipped[frame.id] = 0;
    frame_exact[frame.id]   = 1;
    if (frame.set.ES != 0) es_seen = 1;
    for (int t = 0; t < frame.L(); t++) begin
      longint rb = longint'(first_slot) + t;
      row_frame[rb]       = frame.id;
      row_first[rb]       = first_slot;
      row_es[rb]          = frame.set.ES;
      row_iterations[rb]  = frame.set.I;
      row_clean[rb]       = clean_frame(frame);
      row_skips[frame.id][t] = 0;
    end
    last_row = longint'(first_slot) + frame.L() - 1;
  endfunction

  // A start of frame counted as a reconfiguration drop clears every bit
  function void dropped(longint cycle);
    if (grid_valid) drops.push_back(cycle);
  endfunction

  // Every slot of the grid that has begun by the given cycle
  function void advance(longint cycle);
    if (!grid_valid) return;
    while (next_slot <= last_row + grid_w && grid_base + next_slot * grid_p <= cycle) begin
      slot(next_slot);
      next_slot++;
    end
  endfunction

  function void finish_grid();
    if (!grid_valid) return;
    while (next_slot <= last_row + grid_w) begin
      slot(next_slot);
      next_slot++;
    end
  endfunction

  // Settled bit of row block rb for an issue at cycle c: flags of an own
  // visit known at c - 1 or earlier, and no drop from then until c - 1
  function bit settled(longint rb, longint c);
    longint known[$];
    if (!gains.exists(rb)) return 0;
    known = gains[rb];
    foreach (known[n]) begin
      bit kept = known[n] <= c - 1;
      foreach (drops[d]) if (drops[d] >= known[n] && drops[d] <= c - 1) kept = 0;
      if (kept) return 1;
    end
    return 0;
  endfunction

  // A visit of a neighbour whose write-back is visible and flags unknown
  function bit pending(longint rb, longint c);
    for (longint cu = c - F; cu <= c - D; cu++) begin
      longint visited[$];
      if (!visit_rows.exists(cu)) continue;
      visited = visit_rows[cu];
      foreach (visited[n]) begin
        longint distance = visited[n] > rb ? visited[n] - rb : rb - visited[n];
        if (distance >= 1 && distance <= 3) return 1;
      end
    end
    return 0;
  endfunction

  // Issue steps of slot g under the rule of section 12
  function void slot(longint g);
    int     steps   = (grid_w + rows - 1) / rows;
    int     spacing = steps > D ? steps : D;
    bit     any_es  = 0;
    longint leaves;

    for (int k = 0; k < grid_w; k++) begin
      longint rb = g - grid_w + k;
      if (!row_frame.exists(rb)) continue;
      if (!row_clean[rb]) tainted = 1;
      if (row_es[rb] != 0) any_es = 1;
    end
    if (tainted && any_es) grid_inexact = 1;

    for (int i = 0; i < I_MAX; i++) begin
      for (int m = 0; m < steps; m++) begin
        bit skips[2];
        bit issues[2];
        for (int p = 0; p < rows; p++) begin
          int     k  = rows * m + p;
          longint rb = g - grid_w + k;
          longint c  = grid_base + g * grid_p + A + i * spacing + m;
          issue_t one;
          skips[p]  = 0;
          issues[p] = 0;
          if (k >= grid_w || !row_frame.exists(rb) || i >= row_iterations[rb]) continue;
          one.cycle      = c;
          one.processor  = p;
          one.row        = rb;
          one.pass       = i;
          one.index      = k;
          one.frame      = row_frame[rb];
          one.position   = int'(rb - row_first[rb]);
          one.iterations = row_iterations[rb];
          one.width      = grid_w;
          one.known      = !grid_inexact;
          one.skip       = 0;
          if (one.known && row_es[rb] != 0 && settled(rb, c)) begin
            if (pending(rb, c)) refused++;
            else one.skip = 1;
          end
          due[c].push_back(one);

          if (!one.known) begin
            exact = 0;
            frame_exact[one.frame] = 0;
            continue;
          end
          if (one.skip) begin
            skips[p] = 1;
            skipped++;
            skipped_by[p]++;
            frame_skipped[one.frame]++;
            row_skips[one.frame][one.position]++;
            skip_cycles.push_back(c);
          end else begin
            issues[p] = 1;
            valid_by[p]++;
            visit_rows[c].push_back(rb);
            leaves = grid_base + (rb + grid_w + 1) * grid_p;
            if (c + F < leaves) gains[rb].push_back(c + F);
          end
        end
        if (rows == 2 && skips[0] && issues[1]) first_skips = 1;
        if (rows == 2 && skips[1] && issues[0]) second_skips = 1;
      end
    end

    // Visits older than the pending term are no longer needed
    foreach (visit_rows[cu]) if (cu < grid_base + g * grid_p - 2 * grid_p) visit_rows.delete(cu);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Early-stopping checks of the top-level testbench
// -----------------------------------------------------------------------------
// Every cycle: the model's issue or skip of each planned issue against the
// plan where it is exact, and the valid issues of each row processor,
// probed in the design, against the model. At every counter check: CNT_SKIP
// against the plan where it is exact, and the issue counts since the last
// checkpoint against the model and the plan.
class dmg_tb_es_check;
  localparam int REPORTED = 8;

  virtual dmg_issue_if issue;
  dmg_model            model;
  dmg_tb_es_plan       plan;
  dmg_tb_coverage      coverage;

  // Probe and model counts at the last checkpoint
  longint              probe_mark[2];
  longint              model_mark[2];
  longint              probe_last[2];
  bit                  marked;
  longint              compared;

  // The probed register holds an issue in the cycle after its slot cycle,
  // so the design is compared with the model's issues of the cycle before
  localparam int PROBE_LAG = 1;
  bit [1:0]            issued_before[PROBE_LAG];
  bit [1:0]            skipped_before[PROBE_LAG];

  // Issue-by-issue comparisons and their failures
  longint              planned;
  longint              probed;
  int                  plan_wrong;
  int                  probe_wrong;

  // Issues are compared in every cycle of an early-stopping test, and in
  // other tests once a frame of ES = 1 was accepted, so that the tests of
  // earlier releases keep their checks
  bit                  watch;

  // Model figures: skips of each row block, split steps, events by kind
  int                  row_skips[int][int];
  longint              split_steps[2];
  longint              kinds[int];
  longint              entering_wide;
  longint              entering_skipped;
  int                  events_seen;
  dmg_es_event         seen[$];

  function new(virtual dmg_issue_if issue, dmg_model model, dmg_tb_coverage coverage);
    this.issue    = issue;
    this.model    = model;
    this.coverage = coverage;
    plan          = new();
  endfunction

  // Sampled once the model and the probe have both stepped this cycle
  task run();
    forever begin
      @(negedge issue.clk);
      #1;
      sample_cycle(now());
    end
  endtask

  function void sample_cycle(longint cycle);
    bit [1:0] skipped    = dmg_tb_es_model::step_skipped(model);
    bit [1:0] issued     = dmg_tb_es_model::step_issued(model);
    bit [1:0] valid      = '0;
    bit [1:0] planned_at = '0;
    bit       compare    = watch || plan.es_seen;

    // Design issues of this cycle
    for (int p = 0; p < BUILD_R; p++) begin
      valid[p]      = issue.count[p] != probe_last[p];
      probe_last[p] = issue.count[p];
    end

    // Planned issues against the model
    plan.advance(cycle);
    if (plan.due.exists(cycle)) begin
      dmg_tb_es_plan::issue_t now_due[$] = plan.due[cycle];
      foreach (now_due[n]) begin
        dmg_tb_es_plan::issue_t one = now_due[n];
        int p = one.processor;
        planned_at[p] = 1;
        if (compare && skipped[p] == issued[p]) begin
          report_plan(one, $sformatf("the model has %s", skipped[p] ? "a skip and an issue" : "a bubble"));
        end else if (compare && one.known && one.skip != skipped[p]) begin
          report_plan(one, $sformatf("the plan %s it, the model %s it", one.skip ? "skips" : "issues",
                                     skipped[p] ? "skips" : "issues"));
        end
        if (compare && one.known) planned++;
        if (skipped[p]) begin
          if (!row_skips.exists(one.frame) || !row_skips[one.frame].exists(one.position))
            row_skips[one.frame][one.position] = 0;
          row_skips[one.frame][one.position]++;
          if (coverage != null) coverage.cg_es_pass.sample(dmg_tb_coverage::pass_place(one.pass, one.iterations));
        end
        if (one.pass == 0 && one.index == one.width - 1 && one.width == dmg_tb_set::w_most) begin
          if (issued[p]) begin
            entering_wide++;
            if (coverage != null) coverage.cg_es.sample(dmg_tb_coverage::ES_ENTERING);
          end else begin
            entering_skipped++;
          end
        end
      end
      plan.due.delete(cycle);
    end
    for (int p = 0; p < BUILD_R; p++)
      if (compare && (skipped[p] || issued[p]) && !planned_at[p] && plan.grid_valid)
        report_plan_gap(cycle, p, skipped[p]);

    // Design against the model, issue by issue
`ifndef DMG_TB_GATES
    if (compare && issue.probed && marked) begin
      bit [1:0] expected = issued_before[PROBE_LAG - 1];
      bit [1:0] bubble   = skipped_before[PROBE_LAG - 1];
      for (int p = 0; p < BUILD_R; p++) begin
        probed++;
        if (valid[p] != expected[p]) begin
          probe_wrong++;
          if (probe_wrong <= REPORTED)
            dmg_tb_log::fail($sformatf("issue cycle %0d: row processor %0d %s, the model %s", cycle - PROBE_LAG, p,
                                       valid[p] ? "had a valid issue" : "had no valid issue", expected[p] ? "issued" :
                                       (bubble[p] ? "skipped" : "had no issue")));
        end
      end
    end
`endif
    for (int k = PROBE_LAG - 1; k > 0; k--) begin
      issued_before[k]  = issued_before[k - 1];
      skipped_before[k] = skipped_before[k - 1];
    end
    issued_before[0]  = issued;
    skipped_before[0] = skipped;

    // Steps of a pair split between a skip and an issue
    if (BUILD_R == 2 && skipped[0] && issued[1]) begin
      split_steps[0]++;
      if (coverage != null) coverage.cg_es.sample(dmg_tb_coverage::ES_FIRST_SKIPS);
    end
    if (BUILD_R == 2 && skipped[1] && issued[0]) begin
      split_steps[1]++;
      if (coverage != null) coverage.cg_es.sample(dmg_tb_coverage::ES_SECOND_SKIPS);
    end
    sample_events();
  endfunction

  function void report_plan(dmg_tb_es_plan::issue_t one, string what);
    plan_wrong++;
    if (plan_wrong <= REPORTED)
      dmg_tb_log::fail($sformatf("cycle %0d: issue of row block %0d (frame %0d position %0d) pass %0d index %0d on processor %0d: %s",
                                 one.cycle, one.row, one.frame, one.position, one.pass, one.index, one.processor,
                                 what));
  endfunction

  function void report_plan_gap(longint cycle, int p, bit skip);
    plan_wrong++;
    if (plan_wrong <= REPORTED)
      dmg_tb_log::fail($sformatf("cycle %0d: the model %s on processor %0d where the slot timing has no issue",
                                 cycle, skip ? "skips" : "issues", p));
  endfunction

  // Events of the settled bits since the last call
  function void sample_events();
    for (; events_seen < dmg_tb_es_model::events(model); events_seen++) begin
      dmg_es_event one  = dmg_tb_es_model::event_at(model, events_seen);
      int          kind = dmg_tb_es_model::event_kind(one);
      if (kind < 0) continue;
      seen.push_back(one);
      take(kind);

      // A write of exactly 0 raises the changed flag whatever the read
      if (one.zero && kind != dmg_tb_coverage::ES_LOST_ZERO &&
          kind inside {dmg_tb_coverage::ES_LOST_READ, dmg_tb_coverage::ES_LOST_CHANGED})
        take(dmg_tb_coverage::ES_LOST_ZERO);
    end
  endfunction

  function void take(int kind);
    kinds[kind] = kinds.exists(kind) ? kinds[kind] + 1 : 1;
    if (coverage != null) coverage.cg_es.sample(kind);
  endfunction

  function longint count(int kind);
    sample_events();
    return kinds.exists(kind) ? kinds[kind] : 0;
  endfunction

  function void set_rows(int rows);
    plan.rows = rows;
  endfunction

  function void on_reset();
    plan.on_reset();
    marked = 0;
  endfunction

  // Issues cut off by a reset differ between the pipelines of the design and
  // the model, so counting starts again once the reset is released
  function void mark();
    for (int p = 0; p < BUILD_R; p++) begin
      probe_mark[p] = issue.count[p];
      probe_last[p] = issue.count[p];
      model_mark[p] = dmg_tb_es_model::valid_issues(model, p);
    end
    marked = 1;
  endfunction

  // Counts since the last clear of the counters
  function void cleared();
    plan.clear();
  endfunction

  function void check_skip_count(bit [31:0] data, string what);
    plan.finish_grid();
    if (!plan.exact) begin
      dmg_tb_log::note($sformatf("%s: CNT_SKIP %0d, compared with the model only", what, data));
      return;
    end
    dmg_tb_log::check(data == 32'(plan.skipped),
                      $sformatf("%s: CNT_SKIP %0d, the skip plan gives %0d", what, data, plan.skipped));
  endfunction

  // Cycles with a valid issue in each processor since the last checkpoint,
  // at a quiet decoder, against the model and, where exact, the plan
  function void checkpoint(string what);
    plan.finish_grid();
`ifdef DMG_TB_GATES
    // A netlist has no row processor to probe. The outputs and registers
    // are still compared with the model, the issue counts are not.
    $display("%s: issue counts not compared on a netlist", what);
    return;
`endif
    if (!issue.probed) begin
      dmg_tb_log::fail($sformatf("%s: no issue probe is bound into this build, so issues cannot be counted", what));
      return;
    end
    if (!marked) begin
      dmg_tb_log::fail($sformatf("%s: issue counts have no starting mark since the reset", what));
      mark();
      return;
    end
    for (int p = 0; p < BUILD_R; p++) begin
      longint probe_delta = issue.count[p] - probe_mark[p];
      longint model_delta = dmg_tb_es_model::valid_issues(model, p) - model_mark[p];
      dmg_tb_log::check(probe_delta == model_delta,
                        $sformatf("%s: row processor %0d had %0d cycles with a valid issue, the model issued %0d",
                                  what, p, probe_delta, model_delta));
      if (plan.exact)
        dmg_tb_log::check(probe_delta == plan.valid_by[p],
                          $sformatf("%s: row processor %0d had %0d cycles with a valid issue, the skip plan gives %0d",
                                    what, p, probe_delta, plan.valid_by[p]));
      compared++;
    end
    sample_events();
    mark();
  endfunction

  // A random run that draws ES must have drawn a set that skips
  function void check_drawn();
    dmg_tb_log::note($sformatf("%0d issues skipped in the model", dmg_tb_es_model::skipped(model)));
    dmg_tb_log::check(dmg_tb_es_model::skipped(model) > 0,
                      "early stopping drawn, but no issue was skipped in the model");
  endfunction

  function string figures();
    sample_events();
    return $sformatf({"early stopping: %0d issues against the plan, %0d probe cycles against the model (%0d wrong), ",
                      "%0d issue counts compared, %0d skipped in the model, split steps %0d and %0d, ",
                      "gains %0d, lost to reads %0d, to changes %0d, to zero writes %0d, refused %0d, ",
                      "entering first visits at W_MAX %0d"},
                     planned, probed, probe_wrong, compared, dmg_tb_es_model::skipped(model), split_steps[0],
                     split_steps[1], count(dmg_tb_coverage::ES_GAIN), count(dmg_tb_coverage::ES_LOST_READ),
                     count(dmg_tb_coverage::ES_LOST_CHANGED), count(dmg_tb_coverage::ES_LOST_ZERO),
                     count(dmg_tb_coverage::ES_REFUSED), entering_wide);
  endfunction
endclass
