// =============================================================================
// dmg_tb_tests_tables.svh : every period against every table kind
// =============================================================================

// -----------------------------------------------------------------------------
// t_tables: T = 1 to 4 against every table kind, then one long frame
// -----------------------------------------------------------------------------
// T and the table kind of every set come from the loops, not from a draw, so
// every cp_t, cp_table and t_by_table bin of cg_set is hit on any seed, and
// the last set hits cp_l.long_.
class dmg_t_tables extends dmg_tb_extra_test;
  localparam int KINDS        = 5;
  localparam int P_MOST       = 40;
  localparam int SHORT_LEAST  = 16;
  localparam int SHORT_MOST   = 24;
  localparam int LONG_LEAST   = 128;
  localparam int LONG_MOST    = 511;
  localparam int SET_FRAMES   = 2;
  localparam int TAKE_READ    = 8;

  dmg_tb_set   sets[$];
  dmg_tb_frame firsts[$];
  longint      positions_sent;

  function new(dmg_tb_env env);
    super.new("t_tables", env);
  endfunction

  // A fitting set of the given T, kind and length range, on the grid W, P
  // when both are given
  function dmg_tb_set make(int period, table_kind_e kind, int l_least, int l_most, int w = 0,
                           int p = 0);
    dmg_tb_set set = new();
    bit        drawn;
    set.draw_kind = 0;
    set.kind      = kind;
    if (w > 0)
      drawn = set.randomize() with { T == period; W == w; P == p; L inside {[l_least:l_most]}; };
    else
      drawn = set.randomize() with { T == period; P <= P_MOST; L inside {[l_least:l_most]}; };
    if (!drawn || set.kind != kind || set.code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("no fitting set with T = %0d, table %s, L from %0d to %0d",
                                 period, kind.name(), l_least, l_most));
    return set;
  endfunction

  // Frames of one set, back to back on the running grid or after idle on a
  // new one, and DEC_ACTIVE read once the first frame has taken the set
  task play(dmg_tb_set set, int count, inout dmg_tb_frame last);
    bit          new_grid = !set.same_grid(env.applied);
    dmg_tb_frame first;
    env.budget += dmg_tb_env::cost(set, count) + longint'(env.applied.W + 4) * env.applied.P;
    if (last != null) env.wait_started(last);
    env.configure(set);
    for (int n = 0; n < count; n++) begin
      last = frame(set, n == 0 ? DATA_CODEWORD : env.any_data(), 0, n == 0 && new_grid);
      if (n == 0) first = last;
      env.send(last);
      positions_sent += set.L;
    end
    env.took(set);
    sets.push_back(set);
    firsts.push_back(first);
    wait_scheduled(first);
    expect_active(set, $sformatf("set %s taken", set.describe()), first.sof_cycle + TAKE_READ);
  endtask

  task body();
    dmg_tb_set   grid;
    dmg_tb_set   set;
    dmg_tb_frame last;
    bit          taken[T_MAX][KINDS];
    env.budget = 3000;
    env.reset();

    // Sweep: one grid per T, entered after idle, and the table kinds back to
    // back on it in an order that rotates with T
    grid = env.applied;
    for (int period = 1; period <= T_MAX; period++) begin
      for (int n = 0; n < KINDS; n++) begin
        table_kind_e kind = table_kind_e'((n + period - 1) % KINDS);
        if (n == 0) begin
          do set = make(period, kind, SHORT_LEAST, SHORT_MOST);
          while (set.same_grid(grid) && !dmg_tb_log::abort);
          grid = set;
        end else begin
          set = make(period, kind, SHORT_LEAST, SHORT_MOST, grid.W, grid.P);
        end
        play(set, SET_FRAMES, last);
      end
    end

    // One long frame on the last grid
    set = make(pick(1, T_MAX), table_kind_e'(pick(0, KINDS - 1)), LONG_LEAST, LONG_MOST,
               grid.W, grid.P);
    play(set, 1, last);
    env.wait_quiet();

    // Every set taken by its first frame, every pair of T and kind among them
    foreach (sets[k]) begin
      dmg_tb_log::check(firsts[k].fate == FATE_ACCEPTED,
                        $sformatf("first frame of %s %s", sets[k].describe(), firsts[k].fate.name()));
      if (firsts[k].fate == FATE_ACCEPTED) taken[sets[k].T - 1][int'(sets[k].kind)] = 1;
    end
    foreach (taken[t, k]) begin
      table_kind_e kind = table_kind_e'(k);
      dmg_tb_log::check(taken[t][k], $sformatf("no frame taken with T = %0d and table %s", t + 1,
                                               kind.name()));
    end
    dmg_tb_log::check(set.L >= LONG_LEAST && set.L <= LONG_MOST && firsts[$].fate == FATE_ACCEPTED,
                      $sformatf("long frame %s %s", set.describe(), firsts[$].fate.name()));
    dmg_tb_log::check(env.latency.emitted == positions_sent,
                      $sformatf("%0d positions emitted, %0d sent", env.latency.emitted,
                                positions_sent));
    env.check_counters("tables");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_tables_test(string name, dmg_tb_env env);
  dmg_t_tables tables;
  case (name)
    "t_tables": begin tables = new(env); return tables; end
    default:    return make_j_test(name, env);
  endcase
endfunction
