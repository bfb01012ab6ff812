// =============================================================================
// dmg_tb_tests_mutants_z.svh : directed tests added for release 1.2 mutants
// =============================================================================

// -----------------------------------------------------------------------------
// t_z_codec_stall: variant A, information input stalled for slots inside a
// frame at every Z, so that cutoffs find it at and behind the checked position
// -----------------------------------------------------------------------------
class dmg_t_z_codec_stall extends dmg_tb_z_test;
  // The encoder holds up to 8 information beats ahead of the positions it
  // has taken, so a stall is lengthened by the slots that those beats cover.
  localparam int BEATS_AHEAD = 8;

  function new(dmg_tb_env env);
    super.new("t_z_codec_stall", env);
  endfunction

  // Hold TVALID low for the given cycles after a beat at or past the given
  // position, once the frame's coded start is seen. A stall before the start
  // is taken up by TREADY and makes no beat late. The stall is the driver's
  // own pause after a beat, so the accept cycles that the model reads stay
  // the driver's.
  task stall(dmg_tb_info_frame one, int position, int cycles);
    int percent = one.pause_percent;
    while (codec.driver.current != one && !one.lost) env.cycles(1);
    while (codec.driver.current == one && (one.sof < 0 || codec.driver.position < position))
      env.cycles(1);

    // Every beat is followed by a pause until the first one is seen
    one.pause_percent = 100;
    while (codec.driver.current == one && codec.driver.valid) env.cycles(1);
    one.pause_percent = percent;
    if (codec.driver.current != one) begin
      dmg_tb_log::fail($sformatf("%s: no pause found at or after position %0d", one.describe(), position));
      return;
    end
    codec.driver.pause = cycles;
    $display("[%0d] stall of %0d cycles at position %0d beat %0d of %s", now(), cycles,
             codec.driver.position, codec.driver.beat, one.describe());
  endtask

  task body();
    dmg_tb_set        set;
    dmg_tb_info_frame one;
    dmg_tb_info_frame longest;
    int               last_position;
    int               period;
    int               ahead;
    if (!variant_a_build()) return;
    env.budget = first_frame(env.applied) + 4 * 3 * 24 * 32 + 40_000;
    start_codec();
    codec.coded.loop = 1;
    for (int q = 1; q <= QUARTERS; q++) begin
      period = 4 * q + pick(2, 10);
      set    = sized(q, 5, 2, period < 16 ? 16 : period, 24);
      apply_encoder(set, 1);
      last_position = set.L - set.tails() - 1;
      ahead         = (BEATS_AHEAD + q - 1) / q;

      // Past the beats held ahead, a stall of one slot and a few cycles,
      // then one of three slots
      one = info_frame(set, INFO_WALKING, pick(0, M - 1));
      codec.driver.send(one);
      stall(one, pick(2, 4), (ahead + 1) * set.P + pick(2, set.P - 1));
      longest = info_frame(set);
      codec.driver.send(longest);
      stall(longest, pick(2, 4), (ahead + 3) * set.P);
      codec.driver.send(info_frame(set, INFO_WALKING, 5));
      wait_loop($sformatf("stalled input at Z = %0d", set.Z));
      expect_encoder(set, $sformatf("stalled input at Z = %0d", set.Z));

      // Three slots past the beats held ahead leave two whole positions or
      // more late
      dmg_tb_log::check(longest.late_beats() >= 2 * set.quarters(),
                        $sformatf("%s: %0d late beats, a stall of three slots leaves %0d or more",
                                  longest.describe(), longest.late_beats(), 2 * set.quarters()));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_mutants_z_test(string name, dmg_tb_env env);
  dmg_t_z_codec_stall codec_stall;
  case (name)
    "t_z_codec_stall": begin codec_stall = new(env); return codec_stall; end
    default:           return make_cover_z_test(name, env);
  endcase
endfunction
