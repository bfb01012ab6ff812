// =============================================================================
// dmg_model_cfg.svh : one configuration set and its checks
// =============================================================================

// `table` is a reserved word, so the shift table is the member `shift`
class dmg_cfg;
  int R;
  int W;
  int I;
  int P;
  int L;
  int T;
  int J;
  int Z;
  int ES;
  int shift[T_MAX][DL][COLS];

  // R is the row-processor count of the decoder that checks and runs the
  // set. It is no field of the set, so set_reset keeps it.
  function new(int rows = R_BUILD);
    R = rows;
    set_reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset set
  // ---------------------------------------------------------------------------
  function void set_reset();
    W = 8;
    I = 2;
    P = 16;
    L = 64;
    T = int'(SHIPPED_T);
    J = DL;
    Z = M;
    ES = 0;
    foreach (shift[e, j, c]) shift[e][j][c] = int'(SHIPPED_TABLE[e][j][c]);
  endfunction

  function dmg_cfg copy();
    dmg_cfg other = new(R);
    other.W = W;
    other.I = I;
    other.P = P;
    other.L = L;
    other.T = T;
    other.J = J;
    other.Z = Z;
    other.ES = ES;
    other.shift = shift;
    return other;
  endfunction

  function bit same_grid(dmg_cfg other);
    return other.W == W && other.P == P;
  endfunction

  function bit equals(dmg_cfg other);
    return other.W == W && other.I == I && other.P == P && other.L == L && other.T == T &&
           other.J == J && other.Z == Z && other.ES == ES && other.shift == shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Quarters of M in the circulant, Q = 4Z/M
  function int Q();
    return 4 * Z / M;
  endfunction

  function bit z_valid();
    return Z >= M / 4 && Z <= M && Z % (M / 4) == 0;
  endfunction

  function bit shifts_below_z();
    for (int e = 0; e < T; e++)
      for (int j = 0; j < J; j++)
        for (int c = 0; c < COLS; c++) if (shift[e][j][c] >= Z) return 0;
    return 1;
  endfunction

  function int w_max();
    return 8 * R;
  endfunction

  // Issue steps of a pass, N = ceil(W / R), and the pass spacing S = max(N, D)
  function int steps();
    return (W + R - 1) / R;
  endfunction

  function int spacing(int delay = D);
    return max_int(steps(), delay);
  endfunction

  function bit fits(int delay = D);
    int s = spacing(delay);
    return (I - 1) * s + steps() <= P && (I - 1) * s + delay <= P - 1 && 4 * Q() <= P;
  endfunction

  // Rules in the order of the status codes, first failure wins
  function int code(int delay = D);
    int s = spacing(delay);
    if (W < W_MIN || W > w_max()) return CODE_W_RANGE;
    if (I < 1 || I > I_MAX) return CODE_I_RANGE;
    if (P < P_MIN || P > 255) return CODE_P_RANGE;
    if (L < 16 || L > 512) return CODE_L_RANGE;
    if (T < 1 || T > T_MAX) return CODE_T_RANGE;
    if ((I - 1) * s + steps() > P) return CODE_FIT_SLOT;
    if ((I - 1) * s + delay > P - 1) return CODE_FIT_WB;
    if (J < 3 || J > DL) return CODE_J_RANGE;
    if (!z_valid()) return CODE_Z_RANGE;
    if (!shifts_below_z()) return CODE_SHIFT_RANGE;
    if (4 * Q() > P) return CODE_FIT_BEATS;
    return CODE_OK;
  endfunction

  // Positions L - J + 1 to L - 1 carry no information
  function int tails();
    return J - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Table register view, n = 8e + 2j + c
  // ---------------------------------------------------------------------------
  function int entry(int n);
    return shift[n / 8][(n / 2) % DL][n % 2];
  endfunction

  function void set_entry(int n, int value);
    shift[n / 8][(n / 2) % DL][n % 2] = value;
  endfunction

  // ---------------------------------------------------------------------------
  // Random fitting set, parameters drawn with $urandom
  // ---------------------------------------------------------------------------
  // Z is drawn first so that P can meet the beat rule; q = 0 draws every Q.
  // Every entry of all T_MAX phases is drawn below Z, so a drawn T never
  // meets an unfilled phase.
  function void draw(int p_max = 64, int l_min = 16, int l_max = 64, int q = 0);
    Z = (q > 0 ? q : 1 + $urandom_range(3)) * M / 4;
    do begin
      W = W_MIN + $urandom_range(w_max() - W_MIN);
      I = 1 + $urandom_range(I_MAX - 1);
      P = P_MIN + $urandom_range(max_int(p_max, P_MIN) - P_MIN);
    end while (!fits());
    L = l_min + $urandom_range(l_max - l_min);
    T = 1 + $urandom_range(T_MAX - 1);
    J = 3 + $urandom_range(DL - 3);
    foreach (shift[e, j, c]) shift[e][j][c] = $urandom_range(Z - 1);
  endfunction

  // ES shows only when set, so messages of release 1.3 sets read as before
  function string describe();
    return {$sformatf("R=%0d W=%0d I=%0d P=%0d L=%0d T=%0d J=%0d Z=%0d", R, W, I, P, L, T, J, Z),
            ES != 0 ? " ES=1" : ""};
  endfunction

  // Dump header lines, table entries in phase, offset, column order
  function void write_header(int fd, int delay = D);
    string entries = "";
    $fdisplay(fd, "// M = %0d", M);
    $fdisplay(fd, "// R = %0d", R);
    $fdisplay(fd, "// W = %0d", W);
    $fdisplay(fd, "// I = %0d", I);
    $fdisplay(fd, "// D = %0d", delay);
    $fdisplay(fd, "// P = %0d", P);
    $fdisplay(fd, "// L = %0d", L);
    $fdisplay(fd, "// T = %0d", T);
    $fdisplay(fd, "// J = %0d", J);
    $fdisplay(fd, "// Z = %0d", Z);
    for (int e = 0; e < T; e++)
      for (int j = 0; j < DL; j++)
        for (int c = 0; c < COLS; c++) entries = {entries, $sformatf(" %0d", shift[e][j][c])};
    $fdisplay(fd, "// S =%s", entries);
  endfunction
endclass
