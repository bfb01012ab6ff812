// =============================================================================
// dmg_tb_es.svh : early-stopping skip plan and issue counts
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

  // Cover kind of event k, and the pass of a first clean pass, -1 for others
  static function int event_kind(dmg_model model, int k, output int pass);
    dmg_es_event one = model.get_es_event(k);
    pass = -1;
    case (one.kind)
      ES_FIRST_CLEAN: begin
        pass = one.pass;
        return 0;
      end
      ES_MID_PASS_SKIP:   return dmg_tb_coverage::ES_MID_PASS;
      ES_FLIP_READ_CLEAN: return dmg_tb_coverage::ES_FLIP;
      ES_ZERO_READ:       return dmg_tb_coverage::ES_ZERO;
      ES_SINGLE_PASS:     return dmg_tb_coverage::ES_ONE_PASS;
      default:            return -1;
    endcase
  endfunction

  static function int count(dmg_model model, int kind);
    case (kind)
      dmg_tb_coverage::ES_MID_PASS: return int'(model.es_event_count[int'(ES_MID_PASS_SKIP)]);
      dmg_tb_coverage::ES_FLIP:     return int'(model.es_event_count[int'(ES_FLIP_READ_CLEAN)]);
      dmg_tb_coverage::ES_ZERO:     return int'(model.es_event_count[int'(ES_ZERO_READ)]);
      dmg_tb_coverage::ES_ONE_PASS: return int'(model.es_event_count[int'(ES_SINGLE_PASS)]);
      default:                      return int'(model.es_event_count[int'(ES_FIRST_CLEAN)]);
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Skip plan
// -----------------------------------------------------------------------------
// Predicts every skipped issue from the frames on the line, apart from the
// model, for traffic whose passes are known to be clean. A frame of codeword
// or saturated data without errors never changes a hard decision, so pass 0
// of every slot is clean. A zero channel value in the parity column of
// position t keeps pass 0 of slot t + 1 unclean, where row block t reads it
// first, and pass 1 is then clean. Any other frame in a window with an ES = 1
// row block makes the plan inexact, and its counts are not compared.
class dmg_tb_es_plan;
  localparam int FIRST_ISSUE = 2;   // A
  localparam int KNOWN_AFTER = 6;   // F

  // Row blocks of the current grid by slot index
  int     row_frame[longint];
  int     row_es[longint];
  int     row_iterations[longint];
  bit     row_clean[longint];
  bit     row_zero[longint];

  bit     grid_valid;
  longint grid_base;
  int     grid_w;
  int     grid_p;
  longint next_slot;
  longint last_row;

  // Row processors, from CAPABILITY
  int     rows = 1;

  // Since the last clear of the expectations
  bit     exact = 1;
  longint skipped;
  longint skipped_by[2];
  longint valid_by[2];
  longint skip_cycles[$];

  // Skips of each frame by its id, and whether every slot of it was exact
  longint frame_skipped[int];
  bit     frame_exact[int];

  // Kinds of step seen in exact slots
  bit     mid_pass;
  bit     first_skips;
  bit     second_skips;

  // Slots cut off by a reset never ran, and the counters start from zero
  function void on_reset();
    grid_valid = 0;
    clear();
  endfunction

  function void clear();
    exact    = 1;
    skipped  = 0;
    foreach (skipped_by[p]) skipped_by[p] = 0;
    foreach (valid_by[p]) valid_by[p] = 0;
    skip_cycles.delete();
  endfunction

  static function bit clean_frame(dmg_tb_frame frame);
    return frame.data inside {DATA_CODEWORD, DATA_SATURATED} && frame.errors.size() == 0 && !frame.held_zero;
  endfunction

  // A frame accepted on the grid whose slot 0 starts at base. A frame that
  // starts a new grid ends the slots of the old one first.
  function void accepted(dmg_tb_frame frame, longint base, int first_slot, bit new_grid);
    if (new_grid || !grid_valid) begin
      finish_grid();
      row_frame.delete();
      row_es.delete();
      row_iterations.delete();
      row_clean.delete();
      row_zero.delete();
      grid_valid = 1;
      grid_base  = base;
      grid_w     = frame.set.W;
      grid_p     = frame.set.P;
      next_slot  = 0;
      last_row   = -1;
    end
    frame_skipped[frame.id] = 0;
    frame_exact[frame.id]   = 1;
    for (int t = 0; t < frame.L(); t++) begin
      longint rb = longint'(first_slot) + t;
      row_frame[rb]      = frame.id;
      row_es[rb]         = frame.set.ES;
      row_iterations[rb] = frame.set.I;
      row_clean[rb]      = clean_frame(frame);
      row_zero[rb]       = frame.zero_parity.exists(t);
    end
    last_row = longint'(first_slot) + frame.L() - 1;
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

  // Issue steps of slot g, with the first clean pass of section 12.2
  function void slot(longint g);
    int  steps   = (grid_w + rows - 1) / rows;
    int  spacing = steps > D ? steps : D;
    int  first   = 0;
    bit  any_es  = 0;
    bit  known   = 1;
    bit  skipping[2];

    for (int k = 0; k < grid_w; k++) begin
      longint rb = g - grid_w + k;
      if (!row_frame.exists(rb)) continue;
      if (row_es[rb] != 0) any_es = 1;
      if (!row_clean[rb]) known = 0;
    end
    if (row_frame.exists(g - 1) && row_zero[g - 1]) first = 1;
    if (any_es && !known) begin
      exact = 0;
      for (int k = 0; k < grid_w; k++)
        if (row_frame.exists(g - grid_w + k)) frame_exact[row_frame[g - grid_w + k]] = 0;
    end

    for (int i = 0; i < I_MAX; i++) begin
      for (int m = 0; m < steps; m++) begin
        bit skips[2];
        bit issues[2];
        for (int p = 0; p < rows; p++) begin
          int     k  = rows * m + p;
          longint rb = g - grid_w + k;
          skips[p]  = 0;
          issues[p] = 0;
          if (k >= grid_w || !row_frame.exists(rb) || i >= row_iterations[rb]) continue;
          if (row_es[rb] != 0 && i * spacing + m >= first * spacing + steps + KNOWN_AFTER) begin
            skips[p] = 1;
            skipped++;
            frame_skipped[row_frame[rb]]++;
            skipped_by[p]++;
            skip_cycles.push_back(grid_base + g * grid_p + FIRST_ISSUE + i * spacing + m);
            if (m > 0 && !skipping[p] && known) mid_pass = 1;
            skipping[p] = 1;
          end else begin
            issues[p] = 1;
            valid_by[p]++;
          end
        end
        if (known && rows == 2 && skips[0] && issues[1]) first_skips = 1;
        if (known && rows == 2 && skips[1] && issues[0]) second_skips = 1;
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Early-stopping checks of the top-level testbench
// -----------------------------------------------------------------------------
// CNT_SKIP at every counter check against the plan where it is exact, and the
// cycles with a valid issue in each row processor, counted at the design's
// row processors, against the plan and against the model between two quiet
// checkpoints without a reset between them.
class dmg_tb_es_check;
  virtual dmg_issue_if issue;
  dmg_model            model;
  dmg_tb_es_plan       plan;
  dmg_tb_coverage      coverage;

  // Probe and model counts at the last checkpoint
  longint              probe_mark[2];
  longint              model_mark[2];
  bit                  marked;
  longint              compared;

  // Model events sampled so far, and the split steps of each direction
  int                  events_seen;
  longint              split_steps[2];
  int                  first_clean[int];

  function new(virtual dmg_issue_if issue, dmg_model model, dmg_tb_coverage coverage);
    this.issue    = issue;
    this.model    = model;
    this.coverage = coverage;
    plan          = new();
  endfunction

  // Split steps from the processors of the cycle the model last ticked
  task run();
    forever begin
      @(negedge issue.clk);
      sample_step();
    end
  endtask

  function void sample_step();
    bit [1:0] skipped = dmg_tb_es_model::step_skipped(model);
    bit [1:0] issued  = dmg_tb_es_model::step_issued(model);
    if (skipped[0] && issued[1]) begin
      split_steps[0]++;
      coverage.cg_es.sample(dmg_tb_coverage::ES_FIRST_SKIPS);
    end
    if (skipped[1] && issued[0]) begin
      split_steps[1]++;
      coverage.cg_es.sample(dmg_tb_coverage::ES_SECOND_SKIPS);
    end
  endfunction

  // Cover points from the model's events since the last call
  function void sample_events();
    for (; events_seen < dmg_tb_es_model::events(model); events_seen++) begin
      int pass;
      int kind = dmg_tb_es_model::event_kind(model, events_seen, pass);
      if (pass >= 0) begin
        coverage.cg_es_pass.sample(pass);
        first_clean[pass] = first_clean.exists(pass) ? first_clean[pass] + 1 : 1;
      end else if (kind > 0) begin
        coverage.cg_es.sample(kind);
      end
    end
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

  function string figures();
    string passes = "";
    sample_events();
    foreach (first_clean[i]) passes = {passes, $sformatf(" %0d:%0d", i, first_clean[i])};
    return $sformatf({"early stopping: %0d issue counts compared with the model, probe counts %0d and %0d, ",
                      "%0d skipped in the model, split steps %0d and %0d, first clean passes (pass:slots)%s"},
                     compared, issue.count[0], BUILD_R > 1 ? issue.count[1] : 0,
                     dmg_tb_es_model::skipped(model), split_steps[0], split_steps[1], passes);
  endfunction
endclass
