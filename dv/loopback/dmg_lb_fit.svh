// =============================================================================
// dmg_lb_fit.svh : build capability and the fit rules of a set
// =============================================================================

// R and W_MAX come from CAPABILITY once a top has left reset. Until then
// they hold the values that the build define implies, which the read is
// checked against.
class dmg_lb_build;
  static int R     = BUILD_R;
  static int W_MAX = 8 * BUILD_R;

  // ---------------------------------------------------------------------------
  // Fit rules (Codec Specification, sections 2 and 9.2)
  // ---------------------------------------------------------------------------
  // Issue steps of a pass, N = ceil(W / R)
  static function int steps(int W);
    return (W + R - 1) / R;
  endfunction

  // Cycles between passes, S = max(N, D)
  static function int spacing(int W);
    return max_int(steps(W), D);
  endfunction

  static function bit fits(dmg_cfg set);
    int s = spacing(set.W);
    return (set.I - 1) * s + steps(set.W) <= set.P && (set.I - 1) * s + D <= set.P - 1 &&
           set.P >= 3 * set.Q() && set.P >= 2 * set.Q() + set.n_max();
  endfunction

  // A phase whose mask leaves none of its 2Q parity beats sent
  static function bit punct_all(dmg_cfg set);
    for (int q = 0; q < PHASES; q++)
      if (set.n_sent(q) == 0) return 1;
    return 0;
  endfunction

  // Status code of an APPLY, first failing rule in the order of the codes
  static function int code(dmg_cfg set);
    int s = spacing(set.W);
    if (set.W < 4 || set.W > W_MAX) return CODE_W_RANGE;
    if (set.I < 1 || set.I > I_MAX) return CODE_I_RANGE;
    if (set.P < P_MIN || set.P > 255) return CODE_P_RANGE;
    if (set.L < 16 || set.L > 512) return CODE_L_RANGE;
    if (set.T < 1 || set.T > T_MAX) return CODE_T_RANGE;
    if ((set.I - 1) * s + steps(set.W) > set.P) return CODE_FIT_SLOT;
    if ((set.I - 1) * s + D > set.P - 1) return CODE_FIT_WB;
    if (set.J < 3 || set.J > DL) return CODE_J_RANGE;
    if (!set.z_valid()) return CODE_Z_RANGE;
    if (!set.shifts_below_z()) return CODE_SHIFT_RANGE;
    if (set.P < 3 * set.Q() || set.P < 2 * set.Q() + set.n_max()) return CODE_FIT_BEATS;
    if (punct_all(set)) return CODE_PUNCT_ALL;
    return CODE_OK;
  endfunction

  // Largest I that fits W and P, 0 when none does
  static function int most_i(int W, int P, int quarters);
    int best = 0;
    dmg_cfg set = new();
    set.W = W;
    set.P = P;
    set.Z = quarters * M / 4;
    for (int i = 1; i <= I_MAX; i++) begin
      set.I = i;
      if (fits(set)) best = i;
    end
    return best;
  endfunction

  // Smallest P that fits W, I, Q and the masks
  static function int least_p(dmg_cfg set);
    int s     = spacing(set.W);
    int beats = max_int(3 * set.Q(), 2 * set.Q() + set.n_max());
    return max_int(max_int(P_MIN, beats), max_int((set.I - 1) * s + steps(set.W), (set.I - 1) * s + D + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Random fitting set
  // ---------------------------------------------------------------------------
  // W from 4 to W_MAX, I and P under the fit rules, Z first so that P can
  // meet the beat rule. q = 0 draws every Q. With masks set, masks are drawn
  // after Z, none in a quarter of the draws, so that P can go down to the
  // smallest that the masks allow.
  static function void draw(dmg_cfg set, int p_most = 64, int l_least = 16, int l_most = 64, int q = 0,
                            bit masks = 0);
    set.Z = (q > 0 ? q : 1 + $urandom_range(3)) * M / 4;
    foreach (set.PM[k]) set.PM[k] = 0;
    if (masks && $urandom_range(3) != 0) draw_masks(set);
    do begin
      set.W = 4 + $urandom_range(W_MAX - 4);
      set.I = 1 + $urandom_range(I_MAX - 1);
      set.P = P_MIN + $urandom_range(max_int(p_most, P_MIN) - P_MIN);
    end while (!fits(set));
    if (masks && $urandom_range(2) == 0) set.P = least_p(set);
    set.L = l_least + $urandom_range(l_most - l_least);
    set.T = 1 + $urandom_range(T_MAX - 1);
    set.J = 3 + $urandom_range(DL - 3);
    foreach (set.shift[e, j, c]) set.shift[e][j][c] = $urandom_range(set.Z - 1);
  endfunction

  // Masks that APPLY accepts, bits at and above 2Q drawn too. Half of the
  // phases take a second random mask on top, which punctures three beats in
  // four, so that n_max and with it the smallest P come down.
  static function void draw_masks(dmg_cfg set);
    do begin
      foreach (set.PM[k]) begin
        set.PM[k] = $urandom_range(255);
        if ($urandom_range(1) == 0) set.PM[k] |= $urandom_range(255);
      end
    end while (punct_all(set));
  endfunction
endclass
