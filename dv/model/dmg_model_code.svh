// =============================================================================
// dmg_model_code.svh : reference encoder, syndrome and LLR framing
// =============================================================================

class dmg_code;

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  // info holds the information columns of positions 0 to L-J. A word holds
  // bit b of a position at index b, as on the line: information bits 0 to
  // Z-1, then parity bits. Indices 2Z and above stay 0.
  static function void encode(dmg_cfg cfg, column_t info[], output position_t word[]);
    int z = cfg.Z;
    word = new[cfg.L];
    foreach (word[t]) word[t] = '0;
    for (int t = 0; t < cfg.L - cfg.tails() && t < info.size(); t++)
      for (int r = 0; r < z; r++) word[t][r] = info[t][r];

    for (int t = 0; t < cfg.L; t++) begin
      column_t sigma  = '0;
      int      parity = cfg.shift[t % cfg.T][0][1];
      for (int r = 0; r < z; r++) begin
        bit sum = 0;
        for (int j = 0; j < cfg.J; j++) begin
          if (t - j < 0) continue;
          for (int c = 0; c < COLS; c++) begin
            if (j == 0 && c == 1) continue;
            sum ^= word[t - j][c * z + (r + cfg.shift[(t - j) % cfg.T][j][c]) % z];
          end
        end
        sigma[r] = sum;
      end
      for (int k = 0; k < z; k++) word[t][z + k] = sigma[(k - parity % z + z) % z];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  static function int row_unsatisfied(dmg_cfg cfg, const ref position_t word[], input int t);
    int count = 0;
    int z     = cfg.Z;
    for (int r = 0; r < z; r++) begin
      bit sum = 0;
      for (int j = 0; j < cfg.J; j++) begin
        if (t - j < 0) continue;
        for (int c = 0; c < COLS; c++)
          sum ^= word[t - j][c * z + (r + cfg.shift[(t - j) % cfg.T][j][c]) % z];
      end
      count += sum;
    end
    return count;
  endfunction

  static function int unsatisfied(dmg_cfg cfg, const ref position_t word[]);
    int count = 0;
    for (int t = 0; t < cfg.L; t++) count += row_unsatisfied(cfg, word, t);
    return count;
  endfunction

  // Codeword check: every check satisfied, the tail information zero and
  // nothing at or above bit 2Z
  static function bit is_codeword(dmg_cfg cfg, const ref position_t word[]);
    if (word.size() != cfg.L) return 0;
    foreach (word[t])
      for (int b = 2 * cfg.Z; b < BITS; b++)
        if (word[t][b]) return 0;
    for (int t = cfg.L - cfg.tails(); t < cfg.L; t++)
      for (int b = 0; b < cfg.Z; b++)
        if (word[t][b]) return 0;
    return unsatisfied(cfg, word) == 0;
  endfunction

  // One frame, one bit per line, position then bit, 2Z bits a position
  static function int dump_word(string path, dmg_cfg cfg, const ref position_t word[]);
    int fd = $fopen(path, "w");
    if (fd == 0) return -1;
    cfg.write_header(fd);
    $fdisplay(fd, "// frames = 1");
    foreach (word[t])
      for (int b = 0; b < 2 * cfg.Z; b++) $fdisplay(fd, "%0d", word[t][b]);
    $fclose(fd);
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // LLR framing
  // ---------------------------------------------------------------------------
  // Flips the sign of each channel value where the word holds a 1
  static function void map_word(const ref position_t word[], input byte magnitude[],
                                output byte llr[]);
    llr = new[word.size() * BITS];
    foreach (llr[k]) begin
      int value = int'(magnitude[k]);
      value = word[k / BITS][k % BITS] ? -value : value;

      // A flipped -32 would wrap in six bits, so it is clipped to +31
      llr[k] = byte'((value > 31) ? 31 : value);
    end
  endfunction

  static function void constant_word(const ref position_t word[], input int magnitude,
                                     output byte llr[]);
    byte flat[] = new[word.size() * BITS];
    foreach (flat[k]) flat[k] = byte'(magnitude);
    map_word(word, flat, llr);
  endfunction

  // Channel values keep a stride of BITS a position, of which the first 2Z are used

  // Beat k of position t as line TDATA, LANES six-bit lanes
  static function bit [LANES*6-1:0] line_beat(const ref byte llr[], input int t, int k);
    bit [LANES*6-1:0] data = '0;
    for (int i = 0; i < LANES; i++) data[6 * i +: 6] = 6'(llr[t * BITS + k * LANES + i]);
    return data;
  endfunction
endclass
