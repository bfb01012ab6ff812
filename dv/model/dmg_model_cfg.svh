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
  int PM[PHASES];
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
    foreach (PM[q]) PM[q] = 0;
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
    other.PM = PM;
    other.shift = shift;
    return other;
  endfunction

  function bit same_grid(dmg_cfg other);
    return other.W == W && other.P == P;
  endfunction

  function bit equals(dmg_cfg other);
    return other.W == W && other.I == I && other.P == P && other.L == L && other.T == T &&
           other.J == J && other.Z == Z && other.ES == ES && other.PM == PM && other.shift == shift;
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
    return (I - 1) * s + steps() <= P && (I - 1) * s + delay <= P - 1 && beats_fit();
  endfunction

  // P >= max(3Q, 2Q + n_max), so a tail's hard decisions and every line beat fit
  function bit beats_fit();
    return P >= 3 * Q() && P >= 2 * Q() + n_max();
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
    if (!beats_fit()) return CODE_FIT_BEATS;
    if (punct_all()) return CODE_PUNCT_ALL;
    return CODE_OK;
  endfunction

  // Positions L - J + 1 to L - 1 carry no information
  function int tails();
    return J - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Puncturing
  // ---------------------------------------------------------------------------
  // Mask bits at and above 2Q are ignored
  function bit parity_sent(int t, int n);
    return n >= 0 && n < 2 * Q() && !PM[t % PHASES][n];
  endfunction

  function int n_sent(int t);
    int count = 0;
    for (int n = 0; n < 2 * Q(); n++) count += parity_sent(t, n);
    return count;
  endfunction

  // Parity beat carried at parity cycle i (cycle 2Q + i), -1 past the last
  function int nth_sent(int t, int i);
    int seen = 0;
    for (int n = 0; n < 2 * Q(); n++)
      if (parity_sent(t, n)) begin
        if (seen == i) return n;
        seen++;
      end
    return -1;
  endfunction

  // Parity cycle i that carries parity beat n, -1 when n is punctured
  function int sent_index(int t, int n);
    int seen = 0;
    if (!parity_sent(t, n)) return -1;
    for (int b = 0; b < n; b++) seen += parity_sent(t, b);
    return seen;
  endfunction

  function int n_max();
    int most = 0;
    for (int q = 0; q < PHASES; q++) most = max_int(most, n_sent(q));
    return most;
  endfunction

  function bit punct_all();
    for (int q = 0; q < PHASES; q++) if (n_sent(q) == 0) return 1;
    return 0;
  endfunction

  function bit punctured();
    for (int q = 0; q < PHASES; q++) if (n_sent(q) != 2 * Q()) return 1;
    return 0;
  endfunction

  // First cycle after the last beat of position t, 2Q + n_s
  function int slot_beats(int t);
    return 2 * Q() + n_sent(t);
  endfunction

  // Beat of position t at cycle k of its slot, -1 when the cycle carries none.
  // A tail position has no information beats.
  function int beat_at(int t, int k);
    if (k < 2 * Q()) return t < L - tails() ? k : -1;
    if (k >= slot_beats(t)) return -1;
    return 2 * Q() + nth_sent(t, k - 2 * Q());
  endfunction

  // Cycle of beat n of position t, -1 when it is not sent
  function int beat_cycle(int t, int n);
    if (n < 2 * Q()) return t < L - tails() ? n : -1;
    if (n >= 4 * Q() || sent_index(t, n - 2 * Q()) < 0) return -1;
    return 2 * Q() + sent_index(t, n - 2 * Q());
  endfunction

  // Smallest P that meets P_MIN and the beat rule, whatever W and I need
  function int smallest_p();
    return max_int(P_MIN, max_int(3 * Q(), 2 * Q() + n_max()));
  endfunction

  // Member m of the nested family at the set's Z: the first m * Q pairs of
  // rounds r, phases 0, 2, 1, 3, where phases 0 and 2 take beat 2r + 1 and
  // phases 1 and 3 take beat 2r
  function void set_family(int member);
    int order[PHASES] = '{0, 2, 1, 3};
    foreach (PM[q]) PM[q] = 0;
    for (int k = 0; k < member * Q(); k++) begin
      int phase = order[k % PHASES];
      int round = k / PHASES;
      PM[phase] |= 1 << (phase % 2 == 0 ? 2 * round + 1 : 2 * round);
    end
  endfunction

  // Random masks that APPLY accepts at P, left unchanged when P < 3Q. Bits
  // at and above 2Q are drawn too, because they must be ignored.
  function void draw_masks();
    int room = P - 2 * Q();
    if (room < Q()) return;
    do foreach (PM[q]) PM[q] = $urandom_range(255);
    while (punct_all() || n_max() > room);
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
            ES != 0 ? " ES=1" : "",
            PM.or() != 0 ? $sformatf(" PM=%02h,%02h,%02h,%02h", PM[0], PM[1], PM[2], PM[3]) : ""};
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
    $fdisplay(fd, "// PM = %02h %02h %02h %02h", 8'(PM[0]), 8'(PM[1]), 8'(PM[2]), 8'(PM[3]));
    for (int e = 0; e < T; e++)
      for (int j = 0; j < DL; j++)
        for (int c = 0; c < COLS; c++) entries = {entries, $sformatf(" %0d", shift[e][j][c])};
    $fdisplay(fd, "// S =%s", entries);
  endfunction
endclass
