// =============================================================================
// dmg_lb_tests_punct.svh : loopback tests of puncturing
// =============================================================================

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
virtual class dmg_lb_punct_test extends dmg_lb_sequence_test;
  function new(string name, dmg_lb_env env);
    super.new(name, env);
  endfunction

  // A set of Q quarters at member m of the nested family (Codec
  // Specification, section 13.5), at the smallest P that the member allows.
  // W is drawn until some I fits that P, and I is then the largest that fits.
  function dmg_cfg family_set(int q, int member, int l_most = 24);
    dmg_cfg set;
    do begin
      set = draw(40, l_most, q);
      set.set_family(member);
      set.P = set.smallest_p();
      set.I = I_MAX;
      while (set.I > 1 && !dmg_lb_build::fits(set)) set.I--;
    end while (!dmg_lb_build::fits(set));
    return set;
  endfunction

  // Every coded frame whole and dumped, and the information of every
  // position compared at the far end. A punctured frame may end with UNSAT
  // on a clean line, so positions are counted rather than whole frames.
  function void expect_every_frame();
    int whole    = 0;
    int compared = 0;
    foreach (env.monitor.coded[k]) begin
      dmg_lb_frame frame = env.monitor.coded[k];
      whole    += frame.complete;
      compared += frame.positions_compared == frame.info_positions();
    end
    dmg_tb_log::check(whole == env.monitor.coded.size() && env.monitor.dumped == whole,
                      $sformatf("%0d of %0d coded frames whole, %0d dumped", whole, env.monitor.coded.size(),
                                env.monitor.dumped));
    dmg_tb_log::check(compared == whole,
                      $sformatf("%0d of %0d frames had the information of every position compared at the far end",
                                compared, whole));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Every member of the nested family at every circulant size
// -----------------------------------------------------------------------------
// Members 0 to 4 at Q = 1 to 4, or at +Q alone, each at its smallest P, in a
// random order. Every frame must be decoded, H-checked and compared with the
// information sent.
class dmg_lb_punct_family extends dmg_lb_punct_test;
  function new(dmg_lb_env env);
    super.new("lb_punct_family", env);
  endfunction

  task body();
    dmg_cfg sets[$];
    int     per_set = dmg_tb_test::plusarg("FRAMES", 1);
    int     only_q  = dmg_tb_test::plusarg("Q", 0);

    for (int q = 1; q <= QUARTERS; q++) begin
      if (only_q != 0 && q != only_q) continue;
      for (int member = 0; member <= 4; member++) sets.push_back(family_set(q, member));
    end
    sets.shuffle();
    foreach (sets[k]) dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
    run_sets(sets, per_set);
    expect_every_frame();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Masks, Z and J changed back to back
// -----------------------------------------------------------------------------
// One W and P from 12 to 16, and at every change another Q, J and masks:
// none, random or a member of the family, so that masks come and go in both
// directions. Every change keeps W and P and must start in the slot after
// the old set's last position.
class dmg_lb_punct_mix extends dmg_lb_punct_test;
  function new(dmg_lb_env env);
    super.new("lb_punct_mix", env);
  endfunction

  task body();
    dmg_cfg sets[$];
    dmg_cfg base;
    int     changes = dmg_tb_test::plusarg("CHANGES", 7);
    int     per_set = dmg_tb_test::plusarg("FRAMES", 1);
    int     q       = 0;
    int     masked  = 0;
    int     cleared = 0;

    do base = draw(16, 24, 3);
    while (base.P < 12);
    for (int k = 0; k <= changes; k++) begin
      dmg_cfg set;
      int     next;
      do next = pick(1, 4);
      while (next == q);
      q   = next;
      set = other_z(base, q);
      foreach (set.PM[n]) set.PM[n] = 0;
      case (k % 3)
        1:       dmg_lb_build::draw_masks(set);
        2:       set.set_family(pick(1, 4));
        default: ;
      endcase
      while (!dmg_lb_build::fits(set)) set.set_family(4);
      sets.push_back(set);
      if (k > 0 && set.punctured() && !sets[k - 1].punctured()) masked++;
      if (k > 0 && !set.punctured() && sets[k - 1].punctured()) cleared++;
    end
    foreach (sets[k]) dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
    dmg_tb_log::check(masked > 0 && cleared > 0,
                      $sformatf("stimulus: masks set %0d times and cleared %0d times, neither may be 0", masked,
                                cleared));
    run_sets(sets, per_set);
    dmg_tb_log::check(joined == changes,
                      $sformatf("%0d of %0d changes of masks, Z and J were back to back", joined, changes));
    expect_every_frame();
    env.finish();
  endtask
endclass

// -----------------------------------------------------------------------------
// Masks alone changed in mid-frame
// -----------------------------------------------------------------------------
// One set whose masks change at every APPLY_ENC, which run_sets writes in
// the middle of a frame's information. The frame then coming in keeps the
// old masks, the next one takes the new, and the far decoder takes them
// without an idle cycle.
class dmg_lb_punct_change extends dmg_lb_punct_test;
  function new(dmg_lb_env env);
    super.new("lb_punct_change", env);
  endfunction

  task body();
    dmg_cfg sets[$];
    dmg_cfg base    = draw(24, 24);
    int     changes = dmg_tb_test::plusarg("CHANGES", 4);
    int     per_set = dmg_tb_test::plusarg("FRAMES", 2);

    sets.push_back(base);
    for (int k = 0; k < changes; k++) begin
      dmg_cfg set = base.copy();
      do begin
        dmg_lb_build::draw_masks(set);
        if (k % 2 == 1) foreach (set.PM[n]) set.PM[n] = 0;
      end while (!dmg_lb_build::fits(set) || set.equals(sets[k]));
      sets.push_back(set);
    end
    foreach (sets[k]) dmg_tb_log::note($sformatf("set %0d: %s", k, sets[k].describe()));
    run_sets(sets, per_set);
    dmg_tb_log::check(joined == changes,
                      $sformatf("%0d of %0d changes of masks alone were back to back", joined, changes));
    expect_every_frame();
    env.finish();
  endtask
endclass
