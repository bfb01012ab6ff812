// =============================================================================
// dmg_xcheck.sv : model dumps for the independent Python checks
// =============================================================================

program dmg_xcheck;
  import dmg_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  typedef struct {
    string out;
    string cases;
    int    sets;
    int    noisy_frames;
    int    random_frames;
    int    quiet_frames;
    int    forced_low;
    int    l_max;
    int    p_max;
  } dmg_xcheck_cfg_t;

  localparam int LLR_LOW   = -32;
  localparam int LLR_HIGH  = 31;
  localparam int QUIET_LOW = 6;

  // Early-stopping sets
  localparam int FIRST_ES_SET = 9;
  localparam int TIMING_SET   = 9;
  localparam int MIXED_SET    = 11;

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("xcheck seed %0d M %0d: %s", $get_initial_random_seed(), M, what);
    end
  endfunction

  function automatic int plusarg(string key, int fallback);
    int value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic dmg_xcheck_cfg_t settings();
    dmg_xcheck_cfg_t cfg;
    if (!$value$plusargs("OUT=%s", cfg.out)) cfg.out = "";
    if (!$value$plusargs("CASES=%s", cfg.cases)) cfg.cases = "";
    cfg.sets          = plusarg("SETS", 5);
    cfg.noisy_frames  = plusarg("FRAMES", 2);
    cfg.random_frames = plusarg("RANDOM_FRAMES", 1);
    cfg.quiet_frames  = plusarg("QUIET_FRAMES", 3);
    cfg.forced_low    = plusarg("FORCED_LOW", 8);
    cfg.l_max         = plusarg("L_MAX", 24);
    cfg.p_max         = plusarg("P_MAX", 64);
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel case files
  // ---------------------------------------------------------------------------
  // Header lines are "// key value"; every other line is one 6-bit LLR in hex
  class dmg_xcheck_case;
    string path;
    int    m      = -1;
    int    length = -1;
    int    frames = -1;
    byte   values[];

    function bit load(string file_path);
      int    fd;
      string text;
      string key;
      int    number;
      int    value;
      byte   read_values[$];

      path = file_path;
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        check(0, $sformatf("case file %s cannot be opened", path));
        return 0;
      end
      while ($fgets(text, fd) > 0) begin
        if (text.len() > 0 && text[text.len() - 1] == "\n") text = text.substr(0, text.len() - 2);
        if (text.len() == 0) continue;
        if (text.len() >= 2 && text.substr(0, 1) == "//") begin
          if ($sscanf(text.substr(2, text.len() - 1), "%s %d", key, number) == 2) begin
            if (key == "M") m = number;
            if (key == "L") length = number;
            if (key == "frames") frames = number;
          end
          continue;
        end
        if (text.len() != 2 || $sscanf(text, "%h", value) != 1 || value < 0 || value > 63) begin
          check(0, $sformatf("case file %s: unparsed line '%s'", path, text));
          $fclose(fd);
          return 0;
        end
        read_values.push_back(byte'(value >= 32 ? value - 64 : value));
      end
      $fclose(fd);

      values = new[read_values.size()];
      foreach (read_values[k]) values[k] = read_values[k];
      if (m != M || length < 16 || frames < 1 || values.size() != frames * length * BITS) begin
        check(0, $sformatf("case file %s: M=%0d L=%0d frames=%0d and %0d values, build M=%0d", path, m,
                           length, frames, values.size(), M));
        return 0;
      end
      return 1;
    endfunction

    // Positions 0 to length-1 of one stored frame
    function void take(int frame, int positions, output byte noise[]);
      int first = (frame % frames) * length * BITS;
      noise = new[positions * BITS];
      foreach (noise[k]) noise[k] = values[first + k];
    endfunction
  endclass

  function automatic bit load_cases(string list, ref dmg_xcheck_case cases[$]);
    string path = "";
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        if (path.len() > 0) begin
          dmg_xcheck_case one = new();
          if (!one.load(path)) return 0;
          cases.push_back(one);
        end
        path = "";
      end else begin
        path = {path, string'(list[k])};
      end
    end
    return cases.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Sets
  // ---------------------------------------------------------------------------
  // Sets 0 to 4 keep Z = M: the shipped set, the most issues per row block at
  // J = 3, the fewest at J = 4, then random sets with J = 3 and J = 4 in turn.
  // With two row processors sets 3 and 4 are instead W = 16, I = 2, P = 16,
  // where the last pass spills into the next slot, and a random odd W, where
  // processor 1 is idle in the last step of a pass. Sets 5 to 8 are below M:
  // Q = 1, 2 and 3 at random, then Q = 2 at P = 8. Further sets are random at
  // every Q, except sets 9 to 13, which carry early stopping: W = 8R and
  // I = 2 at P = 16, where the last two steps of pass 1 can be skipped, the
  // most iterations at J = 3, ES set in every other frame, I = 1 and the reset
  // set. Every set runs on the build's R.
  function automatic dmg_cfg make_set(int index, dmg_xcheck_cfg_t cfg);
    dmg_cfg set = new();
    case (index)
      0: ;
      1: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 4);
        set.W = W_MAX;
        set.I = I_MAX;
        set.P = (I_MAX - 1) * set.spacing() + max_int(set.steps(), D + 1);
        set.J = 3;
      end
      3, 4: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 4);
        set.J = index % 2 == 1 ? 3 : 4;
        if (R_BUILD == 2 && index == 3) begin
          set.W = 16;
          set.I = 2;
          set.P = 16;
        end
        if (R_BUILD == 2 && index == 4) begin
          set.W = 5 + 2 * $urandom_range(5);
          set.I = 1 + $urandom_range(I_MAX - 1);
          while (!set.fits()) set.I--;
        end
      end
      2: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 4);
        set.W = 4;
        set.I = 1;
        set.P = 16;
        set.T = 1;
        set.J = 4;
      end
      5, 6, 7: begin
        set.draw(cfg.p_max, 16, cfg.l_max, index - 4);
        set.J = index % 2 == 1 ? 3 : 4;
      end
      8: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 2);
        set.W = 4;
        set.I = 1;
        set.P = P_MIN;
        set.J = 3;
      end
      TIMING_SET: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 4);
        set.W = set.w_max();
        set.I = 2;
        set.P = 16;
        set.J = 4;
      end
      10: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 4);
        set.I = I_MAX;
        set.P = (I_MAX - 1) * set.spacing() + max_int(set.steps(), D + 1);
        set.J = 3;
      end
      MIXED_SET: begin
        set.draw(cfg.p_max, 16, cfg.l_max, 2);
        set.J = 4;
      end
      12: begin
        set.draw(cfg.p_max, 16, cfg.l_max);
        set.I = 1;
        set.J = 3;
      end
      13: ;
      default: begin
        set.draw(cfg.p_max, 16, cfg.l_max);
        set.J = index % 2 == 1 ? 3 : 4;
      end
    endcase
    if (index >= FIRST_ES_SET) set.ES = 1;
    return set;
  endfunction

  // ES of one frame: every other frame of the mixed set clears it
  function automatic int frame_es(int index, int frame);
    if (index < FIRST_ES_SET) return 0;
    if (index == MIXED_SET) return frame % 2;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  // Information lanes Z and above are drawn too, and the encoder must drop them
  function automatic void random_word(dmg_cfg set, output position_t word[]);
    column_t info[] = new[set.L - set.tails()];
    foreach (info[t])
      for (int b = 0; b < M; b += 32) info[t][b +: 32] = $urandom();
    dmg_code::encode(set, info, word);
  endfunction

  // Uniform channel values around a codeword, with some forced to -32
  function automatic void random_llr(const ref position_t word[], input int forced, output byte llr[]);
    byte magnitude[] = new[word.size() * BITS];
    foreach (magnitude[k]) magnitude[k] = byte'(LLR_LOW + int'($urandom_range(LLR_HIGH - LLR_LOW)));
    dmg_code::map_word(word, magnitude, llr);
    for (int n = 0; n < forced; n++) llr[$urandom_range(llr.size() - 1)] = byte'(LLR_LOW);
  endfunction

  // Strong channel values around a codeword, so that passes come out clean,
  // with a few weak wrong signs and, from the second quiet frame on, a few
  // values of 0, which read as no decision
  function automatic void quiet_llr(const ref position_t word[], input int set_z, int quiet, output byte llr[]);
    byte magnitude[] = new[word.size() * BITS];
    foreach (magnitude[k]) magnitude[k] = byte'(QUIET_LOW + int'($urandom_range(LLR_HIGH - QUIET_LOW)));
    for (int n = 0; n <= quiet; n++) begin
      int k = pick_bit(word.size(), set_z);
      magnitude[k] = byte'(-1 - int'($urandom_range(2)));
    end
    for (int n = 0; n < quiet; n++) magnitude[pick_bit(word.size(), set_z)] = 0;
    dmg_code::map_word(word, magnitude, llr);
  endfunction

  // A bit below 2Z of a random position
  function automatic int pick_bit(int positions, int set_z);
    return int'($urandom_range(positions - 1)) * BITS + int'($urandom_range(2 * set_z - 1));
  endfunction

  function automatic int count_low(const ref byte llr[]);
    int count = 0;
    foreach (llr[k]) count += int'(llr[k] == byte'(LLR_LOW));
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Dumps
  // ---------------------------------------------------------------------------
  // Encoder dump: the model's header, frames, then one bit per line, 2Z bits a
  // position
  function automatic bit write_words(string path, dmg_cfg set, const ref position_t words[$][]);
    int fd = $fopen(path, "w");
    if (fd == 0) return 0;
    set.write_header(fd);
    $fdisplay(fd, "// frames = %0d", words.size());
    foreach (words[f, t])
      for (int b = 0; b < 2 * set.Z; b++) $fdisplay(fd, "%0d", words[f][t][b]);
    $fclose(fd);
    return 1;
  endfunction

  // Channel file: one 6-bit two's complement value per line, two hex digits,
  // 2Z values a position
  function automatic bit write_channel(string path, dmg_cfg set, const ref byte frames[$][]);
    int fd = $fopen(path, "w");
    if (fd == 0) return 0;
    $fdisplay(fd, "// M %0d", M);
    if (set.Z != M) $fdisplay(fd, "// Z %0d", set.Z);
    $fdisplay(fd, "// L %0d", set.L);
    $fdisplay(fd, "// frames %0d", frames.size());
    foreach (frames[f, k])
      if (k % BITS < 2 * set.Z) $fdisplay(fd, "%02h", 6'(frames[f][k]));
    $fclose(fd);
    return 1;
  endfunction

  // Posterior dump: the run-time set and R, so that the checker takes D and
  // the offset from its own constants rather than from the model's, then the
  // ES, issued and skipped row blocks of every frame
  function automatic bit write_posteriors(string path, dmg_cfg set, const ref byte frames[$][],
                                          const ref int stops[$], const ref longint issued[$],
                                          const ref longint skipped[$]);
    int    fd           = $fopen(path, "w");
    string entries      = "";
    string es_list      = "";
    string issued_list  = "";
    string skipped_list = "";
    if (fd == 0) return 0;
    foreach (stops[f]) begin
      es_list      = {es_list, $sformatf(" %0d", stops[f])};
      issued_list  = {issued_list, $sformatf(" %0d", issued[f])};
      skipped_list = {skipped_list, $sformatf(" %0d", skipped[f])};
    end
    for (int e = 0; e < set.T; e++)
      for (int j = 0; j < DL; j++)
        for (int c = 0; c < COLS; c++) entries = {entries, $sformatf(" %0d", set.shift[e][j][c])};
    $fdisplay(fd, "// M = %0d", M);
    $fdisplay(fd, "// R = %0d", set.R);
    $fdisplay(fd, "// Z = %0d", set.Z);
    $fdisplay(fd, "// W = %0d", set.W);
    $fdisplay(fd, "// I = %0d", set.I);
    $fdisplay(fd, "// P = %0d", set.P);
    $fdisplay(fd, "// L = %0d", set.L);
    $fdisplay(fd, "// T = %0d", set.T);
    $fdisplay(fd, "// J = %0d", set.J);
    $fdisplay(fd, "// S =%s", entries);
    $fdisplay(fd, "// frames = %0d", frames.size());
    $fdisplay(fd, "// ES =%s", es_list);
    $fdisplay(fd, "// issued =%s", issued_list);
    $fdisplay(fd, "// skipped =%s", skipped_list);
    foreach (frames[f, k])
      if (k % BITS < 2 * set.Z) $fdisplay(fd, "%0d", frames[f][k]);
    $fclose(fd);
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // One set
  // ---------------------------------------------------------------------------
  task automatic run_set(int index, dmg_xcheck_cfg_t cfg, ref dmg_xcheck_case cases[$]);
    dmg_cfg         set = make_set(index, cfg);
    dmg_xcheck_case fitting[$];
    position_t      words[$][];
    byte            channel[$][];
    byte            posteriors[$][];
    int             stops[$];
    longint         issued[$];
    longint         skipped[$];
    longint         skipped_total = 0;
    longint         skipped_clear = 0;
    string          stem = $sformatf("%s/set%0d", cfg.out, index);
    int             lows = 0;
    int             quiet = index >= FIRST_ES_SET ? cfg.quiet_frames : 0;
    dmg_engine      engine = new(D);

    check(set.code() == CODE_OK, $sformatf("set %0d, %s: status %0d", index, set.describe(), set.code()));
    foreach (cases[c]) if (cases[c].length >= set.L) fitting.push_back(cases[c]);
    check(fitting.size() > 0, $sformatf("set %0d, %s: no case file holds %0d positions", index,
                                        set.describe(), set.L));
    if (fitting.size() == 0) return;

    for (int f = 0; f < cfg.noisy_frames + cfg.random_frames + quiet; f++) begin
      position_t word[];
      byte       llr[];
      byte       post[];
      int        status;

      random_word(set, word);
      check(dmg_code::is_codeword(set, word), $sformatf("set %0d frame %0d: model encoder output is not a codeword",
                                                        index, f));
      if (f < cfg.noisy_frames) begin
        byte noise[];
        dmg_xcheck_case source = fitting[(index + f) % fitting.size()];
        source.take((index + f) / fitting.size(), set.L, noise);
        dmg_code::map_word(word, noise, llr);
      end else if (f < cfg.noisy_frames + cfg.random_frames) begin
        random_llr(word, cfg.forced_low, llr);
        lows += count_low(llr);
      end else begin
        quiet_llr(word, set.Z, f - cfg.noisy_frames - cfg.random_frames, llr);
      end

      set.ES = frame_es(index, f);
      status = dmg_engine::decode_frame(set, llr, post, D, engine);
      check(status == CODE_OK, $sformatf("set %0d frame %0d: decode_frame returned %0d", index, f, status));
      words.push_back(word);
      channel.push_back(llr);
      posteriors.push_back(post);
      stops.push_back(set.ES);
      issued.push_back(engine.issued_count);
      skipped.push_back(engine.skipped_count);
      check(engine.issued_count + engine.skipped_count == longint'(set.L) * set.W * set.I,
            $sformatf("set %0d frame %0d: %0d issued and %0d skipped row blocks, W I L = %0d", index, f,
                      engine.issued_count, engine.skipped_count, set.L * set.W * set.I));
      skipped_total += engine.skipped_count;
      if (set.ES == 0) skipped_clear += engine.skipped_count;
    end
    if (cfg.random_frames > 0 && cfg.forced_low > 0)
      check(lows > 0, $sformatf("set %0d: no channel value of -32 in the random frames", index));

    // Issues of frames with ES = 0 are never skipped, and the quiet frames
    // of the timing set have clean passes
    check(skipped_clear == 0, $sformatf("set %0d: %0d skipped row blocks in frames with ES = 0", index, skipped_clear));
    if (index == TIMING_SET && quiet > 0)
      check(skipped_total > 0, $sformatf("set %0d, %s: nothing skipped", index, set.describe()));

    check(write_words({stem, "_code.txt"}, set, words), $sformatf("%s_code.txt cannot be written", stem));
    check(write_channel({stem, "_llr.hex"}, set, channel), $sformatf("%s_llr.hex cannot be written", stem));
    check(write_posteriors({stem, "_post.txt"}, set, posteriors, stops, issued, skipped),
          $sformatf("%s_post.txt cannot be written", stem));
    $display("set %0d: %s, %0d frames, %0d values of -32, %0d row blocks skipped, dumps %s_*", index,
             set.describe(), words.size(), lows, skipped_total, stem);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    automatic dmg_xcheck_cfg_t cfg = settings();
    dmg_xcheck_case            cases[$];

    $display("xcheck, seed %0d, M = %0d", $get_initial_random_seed(), M);
    check(cfg.sets >= 1 && cfg.noisy_frames >= 1 && cfg.random_frames >= 0,
          $sformatf("SETS=%0d FRAMES=%0d RANDOM_FRAMES=%0d", cfg.sets, cfg.noisy_frames, cfg.random_frames));
    check(cfg.l_max >= 16 && cfg.p_max >= 16, $sformatf("L_MAX=%0d P_MAX=%0d", cfg.l_max, cfg.p_max));
    if (cfg.out.len() == 0) check(0, "no output folder, +OUT=folder");
    else if (!load_cases(cfg.cases, cases)) check(0, $sformatf("no channel case loaded from +CASES=%s", cfg.cases));
    else for (int s = 0; s < cfg.sets; s++) run_set(s, cfg, cases);

    // Closing count
    $display("%0d passed, %0d failed", passed, failed);
    assert (failed == 0 && passed > 0)
    else $error("xcheck: %0d checks failed", failed);
  end
endprogram
