// =============================================================================
// dmg_lb_code.svh : syndrome of a frame at its own J
// =============================================================================

// Written from the Codec Specification, section 3, apart from the model's
// code class, so that the far UNSAT flags and the coded frames are checked
// against a second reading of the J rule.
class dmg_lb_code;

  // Unsatisfied checks of row block t, edges j = 0 to J-1 inside the frame.
  // A word holds the Z information bits and then the Z parity bits.
  static function int row_unsatisfied(dmg_cfg set, const ref position_t word[], input int t);
    int count = 0;
    int z     = set.Z;
    for (int r = 0; r < z; r++) begin
      bit sum = 0;
      for (int j = 0; j < set.J && j <= t; j++) begin
        int phase = (t - j) % set.T;
        for (int c = 0; c < COLS; c++) sum ^= word[t - j][c * z + (r + set.shift[phase][j][c]) % z];
      end
      count += sum;
    end
    return count;
  endfunction

  // Every check satisfied, the information of the J-1 tail positions zero and
  // nothing at or above bit 2Z
  static function bit is_codeword(dmg_cfg set, const ref position_t word[]);
    if (word.size() != set.L) return 0;
    foreach (word[t])
      for (int b = 2 * set.Z; b < BITS; b++)
        if (word[t][b]) return 0;
    for (int t = set.L - set.J + 1; t < set.L; t++)
      for (int b = 0; b < set.Z; b++)
        if (word[t][b]) return 0;
    for (int t = 0; t < set.L; t++)
      if (row_unsatisfied(set, word, t) != 0) return 0;
    return 1;
  endfunction
endclass
