// =============================================================================
// dmg_tb_tests_cover_z.svh : directed tests of circulant size cover points
// =============================================================================

// -----------------------------------------------------------------------------
// t_z_long_period: Z = M/2 on slots above 16 cycles
// -----------------------------------------------------------------------------
class dmg_t_z_long_period extends dmg_tb_z_test;
  function new(dmg_tb_env env);
    super.new("t_z_long_period", env);
  endfunction

  task body();
    int        frames = plusarg("FRAMES", 4);
    dmg_tb_set set;
    dmg_tb_set sets[$];
    dmg_tb_set wide;
    longint    first;
    int        order[$];

    // Back to back at P = 17, exact latency and no slot dropped
    set = sized(2, 6, 2, 17, 32);
    wide = sized(2, 5, 3, pick(24, 80), 20);
    env.budget = dmg_tb_env::cost(set, frames) + 12 * dmg_tb_env::cost(wide, 2) +
                 dmg_tb_env::cost(wide, 4) + 20_000;
    env.reset();
    env.configure(set);
    for (int k = 0; k < frames; k++) env.send(frame(set, k == 0 ? DATA_CODEWORD : env.any_data(), 0, k == 0));
    env.took(set);
    env.wait_quiet();
    first = env.line.send_next - longint'(frames) * set.L * set.P;
    expect_latency(set, frames, first, "Z = M/2 at P = 17");
    dmg_tb_log::check(env.line.recon_expected == 0 && env.latency.lost == 0, "a frame was dropped in the plan");
    env.check_counters("Z = M/2 at P = 17");

    // A longer slot drawn, then every Z back to back on its grid
    run_set(wide, 3);
    walk(order);
    sets.push_back(resized(wide, order[0]));
    for (int k = 1; k < order.size(); k++) sets.push_back(resized(wide, order[k]));
    chain(sets, $sformatf("Z back to back at P = %0d", wide.P));
  endtask
endclass

// -----------------------------------------------------------------------------
// t_z_top_period: every Z at P = 255, the longest slot
// -----------------------------------------------------------------------------
class dmg_t_z_top_period extends dmg_tb_z_test;
  // Largest value of the 8-bit CFG_P
  localparam int P_TOP = 255;

  function new(dmg_tb_env env);
    super.new("t_z_top_period", env);
  endfunction

  task body();
    dmg_tb_set set = sized(1, 4, 1, P_TOP, 16);
    env.budget = QUARTERS * dmg_tb_env::cost(set, 2) + 5000;
    env.reset();
    for (int q = 1; q <= QUARTERS; q++) run_set(resized(set, q), 2);
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_cover_z_test(string name, dmg_tb_env env);
  dmg_t_z_long_period long_period;
  dmg_t_z_top_period  top_period;
  case (name)
    "t_z_long_period": begin long_period = new(env); return long_period; end
    "t_z_top_period":  begin top_period  = new(env); return top_period;  end
    default:           return make_r_test(name, env);
  endcase
endfunction
