// =============================================================================
// dmg_tb_items.svh : results, configuration sets, frames and stimulus data
// =============================================================================

// -----------------------------------------------------------------------------
// Results
// -----------------------------------------------------------------------------
class dmg_tb_log;
  static int    passed;
  static int    failed;
  static int    fail_limit = 1;
  static bit    abort;
  static string test_name  = "none";
  static string setting    = "reset set";

  static function void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  static function void fail(string what);
    failed++;
    $error("%s seed %0d M %0d cycle %0d: %s\n    running %s", test_name,
           $get_initial_random_seed(), M, now(), what, setting);
    if (failed >= fail_limit) abort = 1;
  endfunction

  static function void note(string what);
    $display("[%0d] %s", now(), what);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Configuration set
// -----------------------------------------------------------------------------
class dmg_tb_set;
  // Random tests set z_random to draw Z, every other set runs at Z = M
  static bit        z_random;

  // Row processors and largest window of the build, from CAPABILITY. Until
  // it is read a set is sized for one processor, which every build takes.
  static int        rows   = 1;
  static int        w_most = WIDE_W;

  // Random tables that a looped test decodes must have no codewords of
  // weight 2, so it clears corners to draw only random and shipped tables
  static bit        corners = 1;

  // Random tests set es_random to draw early stopping, every other set keeps
  // ES = 0 unless a test sets it
  static bit        es_random;

  // Random tests set pm_random to draw puncturing masks and P down to the
  // smallest that fits, every other set keeps the masks 0 unless a test sets them
  static bit        pm_random;

  rand int          W;
  rand int          I;
  rand int          P;
  rand int          L;
  rand int          T;
  rand int          J;
  rand int          Q;
  rand int          N;
  int               Z;
  int               ES;
  int               PM[PHASES];
  bit               draw_z;
  table_kind_e      kind;
  bit               draw_kind = 1;
  int               shift[T_MAX][DL][COLS];

  // Family member of the masks, refilled at every Z, or -1 for masks given
  // as they are
  int               member;

  // Most parity beats a phase sends at Q = 1 to 4, above P when a phase
  // would send none, for the beat rule of the solver
  int               sent_most[QUARTERS + 1];

  constraint c_range {
    W inside {[4:w_most]};
    I inside {[1:I_MAX]};
    P inside {[P_LEAST:255]};
    L inside {[16:512]};
    T inside {[1:T_MAX]};
    J inside {[J_LEAST:DL]};
    Q inside {[1:QUARTERS]};
  }

  // Issue steps of a pass, N = ceil(W / R), with rows fixed for the draw.
  // N is bounded first, because int products wrap in the solver as they do
  // in any expression, and a large negative N would meet every bound below.
  constraint c_steps {
    N inside {[1:w_most]};
    N * rows >= W;
    N * rows <= W + rows - 1;
  }

  constraint c_fit {
    (I - 1) * ((N > D) ? N : D) + N <= P;
    (I - 1) * ((N > D) ? N : D) + D <= P - 1;
    P >= 3 * Q;
    Q == 1 -> P >= 2 + sent_most[1];
    Q == 2 -> P >= 4 + sent_most[2];
    Q == 3 -> P >= 6 + sent_most[3];
    Q == 4 -> P >= 8 + sent_most[4];
  }

  constraint c_z {
    !draw_z -> Q == QUARTERS;
  }

  function new();
    W      = 8;
    I      = 2;
    P      = 16;
    L      = 64;
    T      = SHIPPED_T;
    J      = DL;
    Q      = QUARTERS;
    Z      = M;
    draw_z = z_random;
    member = 0;
    foreach (PM[q]) PM[q] = 0;
    fill(TABLE_SHIPPED);
  endfunction

  // Masks drawn ahead of the solver: none, a family member or random masks
  // that leave a beat of every phase at Q = 4 at least
  function void pre_randomize();
    int draw = pm_random ? pick(0, 9) : 0;
    if (draw < 3) begin
      set_family(0);
    end else if (draw < 8) begin
      member = pick(1, 4);
    end else begin
      member = -1;
      do foreach (PM[q]) PM[q] = pick(0, 255);
      while (sent_least(QUARTERS) == 0);
    end
    for (int q = 1; q <= QUARTERS; q++) sent_most[q] = most_at(q);
  endfunction

  // Table kind drawn outside the solver, six random tables to one of each corner
  function void post_randomize();
    int draw = pick(0, 9);
    Z = Q * QUARTER;
    if (member >= 0) set_family(member);
    if (pm_random && pick(0, 2) == 0) P = least_p();
    if (es_random) ES = pick(0, 1);
    if (N != steps())
      dmg_tb_log::fail($sformatf("drawn N = %0d at W = %0d and R = %0d, expected %0d", N, W, rows,
                                 steps()));
    if (draw_kind && corners) kind = draw < 6 ? TABLE_RANDOM : table_kind_e'(draw - 5);
    else if (draw_kind) kind = draw < 7 ? TABLE_RANDOM : TABLE_SHIPPED;
    fill(kind);

    // The shipped table taken modulo a small Z can join both columns too
    if (!corners && !no_weight_two()) fill(TABLE_RANDOM);

    // Every drawn set fits
    if (code() != STATUS_OK)
      dmg_tb_log::fail($sformatf("drawn set %s is refused with code %0d", describe(), code()));
  endfunction

  // Issue steps of a pass and the pass spacing S = max(N, D)
  function int steps();
    return (W + rows - 1) / rows;
  endfunction

  function int spacing();
    return steps() > D ? steps() : D;
  endfunction

  // Largest I that fits the slot at this W and P, 0 when none does
  function int most_iterations();
    for (int i = I_MAX; i >= 1; i--)
      if ((i - 1) * spacing() + steps() <= P && (i - 1) * spacing() + D <= P - 1) return i;
    return 0;
  endfunction

  // Smallest P that fits W, I, Z and the masks
  function int least_p();
    int fit = (I - 1) * spacing() + steps();
    if ((I - 1) * spacing() + D + 1 > fit) fit = (I - 1) * spacing() + D + 1;
    if (smallest_p() > fit) fit = smallest_p();
    return fit;
  endfunction

  // Circulant size, the table and family masks refilled below it
  function void set_z(int z);
    Z = z;
    Q = z / QUARTER;
    if (member >= 0) set_family(member);
    fill(kind);
  endfunction

  // ---------------------------------------------------------------------------
  // Puncturing
  // ---------------------------------------------------------------------------
  // Parity beat n of position t is sent. Mask bits at and above 2Q are ignored.
  function bit parity_sent(int t, int n);
    return n >= 0 && n < 2 * quarters() && !PM[t % PHASES][n];
  endfunction

  function int n_sent(int t);
    int count = 0;
    for (int n = 0; n < 2 * quarters(); n++) count += parity_sent(t, n);
    return count;
  endfunction

  // Parity beat carried at cycle 2Q + i of the slot of position t
  function int nth_sent(int t, int i);
    int seen = 0;
    for (int n = 0; n < 2 * quarters(); n++)
      if (parity_sent(t, n)) begin
        if (seen == i) return n;
        seen++;
      end
    return -1;
  endfunction

  function int n_max();
    int most = 0;
    for (int q = 0; q < PHASES; q++) if (n_sent(q) > most) most = n_sent(q);
    return most;
  endfunction

  function bit punct_all();
    for (int q = 0; q < PHASES; q++) if (n_sent(q) == 0) return 1;
    return 0;
  endfunction

  function bit punctured();
    for (int q = 0; q < PHASES; q++) if (n_sent(q) != 2 * quarters()) return 1;
    return 0;
  endfunction

  // First cycle of position t past its last beat, and its first beat
  function int slot_beats(int t);
    return 2 * quarters() + n_sent(t);
  endfunction

  function int first_cycle(int t);
    return is_tail(t) ? 2 * quarters() : 0;
  endfunction

  // Beat of the position carried at cycle k of the slot of position t
  function int beat_at(int t, int k);
    return k < 2 * quarters() ? k : 2 * quarters() + nth_sent(t, k - 2 * quarters());
  endfunction

  // Smallest P of the beat rule and the P range
  function int smallest_p();
    int least = 3 * quarters();
    if (2 * quarters() + n_max() > least) least = 2 * quarters() + n_max();
    return least > P_LEAST ? least : P_LEAST;
  endfunction

  // Fewest and most parity beats a phase sends at q quarters. A phase that
  // sends none makes the beat rule unmeetable at that q.
  function int sent_least(int q);
    int least = 2 * q;
    for (int phase = 0; phase < PHASES; phase++) begin
      int count = 0;
      for (int n = 0; n < 2 * q; n++) count += !PM[phase][n];
      if (count < least) least = count;
    end
    return least;
  endfunction

  function int most_at(int q);
    int keep[PHASES] = PM;
    int most = 0;
    if (member >= 0) family_masks(member, q, PM);
    if (sent_least(q) == 0) most = 1000;
    else
      for (int phase = 0; phase < PHASES; phase++) begin
        int count = 0;
        for (int n = 0; n < 2 * q; n++) count += !PM[phase][n];
        if (count > most) most = count;
      end
    PM = keep;
    return most;
  endfunction

  // Member m of the nested family at q quarters: the first m * q pairs of
  // rounds r and phases 0, 2, 1, 3, phases 0 and 2 taking beat 2r + 1 and
  // phases 1 and 3 beat 2r
  static function void family_masks(int m, int q, output int masks[PHASES]);
    int order[PHASES] = '{0, 2, 1, 3};
    foreach (masks[phase]) masks[phase] = 0;
    for (int k = 0; k < m * q; k++) begin
      int phase = order[k % PHASES];
      int round = k / PHASES;
      masks[phase] |= 1 << (phase % 2 == 0 ? 2 * round + 1 : 2 * round);
    end
  endfunction

  function void set_family(int m);
    member = m;
    family_masks(m, quarters(), PM);
  endfunction

  function void set_masks(int pm0, int pm1, int pm2, int pm3);
    member = -1;
    PM     = '{pm0, pm1, pm2, pm3};
  endfunction

  // CFG_PM, DEC_ACTIVE_PM and ENC_ACTIVE_PM read value
  function bit [31:0] masks_word();
    bit [31:0] word = '0;
    foreach (PM[q]) word[MASK_BITS * q +: MASK_BITS] = MASK_BITS'(PM[q]);
    return word;
  endfunction

  function bit same_masks(dmg_tb_set other);
    return other.masks_word() == masks_word();
  endfunction

  function bit in_use(int e, int j);
    return e < T && j < J;
  endfunction

  // Table corners. Entries in use stay below Z. Below Z = M the shipped and
  // recommended tables are taken modulo Z, and a random table leaves its
  // unused entries anywhere below M.
  //
  // The shipped and recommended tables fill phases 0 to 2 only. A set of
  // T = 4 on them gets a random phase 3, because the all-zero phase would
  // join both columns of a position to the same checks, a codeword of
  // weight 2. A random phase is redrawn until its two columns differ at
  // some offset j < J, for the same reason.
  function void fill(table_kind_e table_kind);
    int same = pick(0, Z - 1);
    kind = table_kind;
    foreach (shift[e, j, c]) begin
      case (table_kind)
        TABLE_ZERO:        shift[e][j][c] = 0;
        TABLE_TOP:         shift[e][j][c] = Z - 1;
        TABLE_EQUAL:       shift[e][j][c] = same;
        TABLE_SHIPPED:     shift[e][j][c] = int'(SHIPPED_TABLE[e][j][c]) % Z;
        TABLE_RECOMMENDED: shift[e][j][c] = int'(RECOMMENDED_J3_TABLE[e][j][c]) % Z;
        default:           shift[e][j][c] = in_use(e, j) ? pick(0, Z - 1) : pick(0, M - 1);
      endcase
    end
    if (table_kind == TABLE_SHIPPED) fill_phases(int'(SHIPPED_T));
    if (table_kind == TABLE_RECOMMENDED) fill_phases(int'(RECOMMENDED_J3_T));
    if (table_kind == TABLE_RANDOM) fill_phases(0);
  endfunction

  // Phases from first up to T - 1 drawn with distinct columns
  function void fill_phases(int first);
    for (int e = first; e < T; e++) begin
      while (twin_columns(e))
        for (int j = 0; j < J; j++)
          for (int c = 0; c < COLS; c++) shift[e][j][c] = pick(0, Z - 1);
    end
  endfunction

  // Both columns of phase e meet the same checks
  function bit twin_columns(int e);
    for (int j = 0; j < J; j++)
      if (shift[e][j][0] != shift[e][j][1]) return 0;
    return 1;
  endfunction

  // No phase in use has twin columns
  function bit no_weight_two();
    for (int e = 0; e < T; e++)
      if (twin_columns(e)) return 0;
    return 1;
  endfunction

  function dmg_tb_set copy();
    dmg_tb_set other = new();
    other.W      = W;
    other.I      = I;
    other.P      = P;
    other.L      = L;
    other.T      = T;
    other.J      = J;
    other.Q      = Q;
    other.N      = N;
    other.Z      = Z;
    other.ES     = ES;
    other.PM     = PM;
    other.member = member;
    other.draw_z = draw_z;
    other.kind   = kind;
    other.shift  = shift;
    return other;
  endfunction

  function bit same_grid(dmg_tb_set other);
    return other.W == W && other.P == P;
  endfunction

  // Refusal rules in the order of the status codes
  function int code();
    if (W < 4 || W > w_most) return STATUS_W_RANGE;
    if (I < 1 || I > 8) return STATUS_I_RANGE;
    if (P < P_LEAST || P > 255) return STATUS_P_RANGE;
    if (L < 16 || L > 512) return STATUS_L_RANGE;
    if (T < 1 || T > 4) return STATUS_T_RANGE;
    if ((I - 1) * spacing() + steps() > P) return STATUS_FIT_SLOT;
    if ((I - 1) * spacing() + D > P - 1) return STATUS_FIT_WB;
    if (J < J_LEAST || J > DL) return STATUS_J_RANGE;
    if (Z < QUARTER || Z > M || Z % QUARTER != 0) return STATUS_Z_RANGE;
    for (int e = 0; e < T; e++)
      for (int j = 0; j < J; j++)
        for (int c = 0; c < COLS; c++)
          if (shift[e][j][c] >= Z) return STATUS_SHIFT_RANGE;
    if (P < 3 * quarters() || P < 2 * quarters() + n_max()) return STATUS_FIT_BEATS;
    if (punct_all()) return STATUS_PUNCT_ALL;
    return STATUS_OK;
  endfunction

  // Last J - 1 positions, whose information column is zero
  function int tails();
    return J - 1;
  endfunction

  function bit is_tail(int t);
    return t >= L - tails();
  endfunction

  // Quarters of the circulant, Q = 4Z/M
  function int quarters();
    return Z / QUARTER;
  endfunction

  // Recommended (3,6) table of the build's M and its period
  function void recommended_j3();
    J = J_LEAST;
    T = int'(RECOMMENDED_J3_T);
    fill(TABLE_RECOMMENDED);
  endfunction

  function int entry(int n);
    return shift[n / 8][(n / 2) % DL][n % 2];
  endfunction

  // DEC_ACTIVE and DEC_ACTIVE_L read values
  function bit [31:0] active_word();
    bit [31:0] word = '0;
    word[3:0]   = 4'(W);
    word[7:4]   = 4'(I);
    word[10:8]  = 3'(T);
    word[ACTIVE_W_HIGH] = W >= 16;
    word[14:12] = 3'(J);
    word[ACTIVE_ES] = ES != 0;
    word[23:16] = 8'(P);
    return word;
  endfunction

  function bit [31:0] active_length();
    return 32'(L & 'h3FF) | ((32'(Z) & CFG_Z_MASK) << 16);
  endfunction

  function dmg_cfg model_cfg();
    dmg_cfg cfg = new();
    cfg.W     = W;
    cfg.I     = I;
    cfg.P     = P;
    cfg.L     = L;
    cfg.T     = T;
    cfg.J     = J;
    cfg.Z     = Z;
    cfg.ES    = ES;
    cfg.PM    = PM;
    cfg.shift = shift;
    return cfg;
  endfunction

  function string describe();
    return {$sformatf("W=%0d I=%0d P=%0d L=%0d T=%0d J=%0d Z=%0d ES=%0d table=%s", W, I, P, L, T, J, Z, ES,
                      kind.name()),
            masks_word() != 0 ? $sformatf(" PM=%02h.%02h.%02h.%02h", PM[0], PM[1], PM[2], PM[3]) : ""};
  endfunction
endclass

// -----------------------------------------------------------------------------
// Frame items
// -----------------------------------------------------------------------------
class dmg_tb_error;
  error_kind_e kind;
  int          position;
  int          beat;

  function new(error_kind_e kind, int position = 0, int beat = 0);
    this.kind     = kind;
    this.position = position;
    this.beat     = beat;
  endfunction

  function string describe();
    return $sformatf("%s position %0d beat %0d", kind.name(), position, beat);
  endfunction
endclass

// One position due at the decoder output
class dmg_tb_record;
  int     frame;
  int     t;
  int     L;
  int     W;
  int     I;
  int     P;
  int     J;
  int     Q;
  int     sent;
  bit     tail;
  bit     flag;
  longint reference;

  // Cycles of the slot that carry the position's line beats, and its soft
  // or hard-decision output beats
  function int slot_end();
    return 2 * Q + sent;
  endfunction

  function int out_length();
    if (VARIANT_A) return tail ? out_tail_beats(Q) : out_beats(Q);
    return tail ? sent : 2 * Q + sent;
  endfunction

  function longint due();
    return reference + longint'(W + 2) * P;
  endfunction

  function string describe();
    return $sformatf("frame %0d position %0d of %0d (W=%0d P=%0d J=%0d Z=%0d, reference cycle %0d)",
                     frame, t, L, W, P, J, Q * QUARTER, reference);
  endfunction
endclass

class dmg_tb_frame;
  int            id;
  dmg_tb_set     set;
  data_kind_e    data;
  int            noise_case;
  bit            new_set;

  // Placement: gap_slots and shift on the sender's grid, or after_idle, or an absolute start
  int            gap_slots;
  int            shift;
  bit            after_idle;
  longint        start_at = -1;

  byte           llr[];
  dmg_tb_error   errors[$];

  // Positions whose parity column carries a channel value of 0, and a frame
  // with a whole position of 0 that keeps every pass of its row blocks unclean
  bit            zero_parity[int];
  bit            held_zero;

  // Number of the frame among those the decoder accepted since the start
  int            accepted_number = -1;

  // Filled when the line driver schedules the frame
  bit            scheduled;
  bit            done;
  longint        sof_cycle;
  fate_e         fate;
  int            cadence;
  dmg_tb_record  records[];

  function new(dmg_tb_set set, data_kind_e data = DATA_CODEWORD);
    this.set  = set;
    this.data = data;
  endfunction

  function int L();
    return set.L;
  endfunction

  function int P();
    return set.P;
  endfunction

  function bit has_error(error_kind_e kind);
    foreach (errors[k]) if (errors[k].kind == kind) return 1;
    return 0;
  endfunction

  function string describe();
    string text = $sformatf("frame %0d %s data=%s", id, set.describe(), data.name());
    foreach (errors[k]) text = {text, ", ", errors[k].describe()};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Channel cases
// -----------------------------------------------------------------------------
// A case file holds the channel values of all-zero codewords, used here as a
// pool of noise that any frame length draws from.
class dmg_tb_case;
  string path;
  int    m;
  int    length;
  int    frames;
  real   ebn0;
  int    seed;
  byte   values[];
  int    cursor;

  function bit load(string file_path);
    int    fd;
    string text;
    byte   read_values[$];
    path = file_path;
    m    = -1;
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      dmg_tb_log::fail($sformatf("case file %s cannot be opened", path));
      return 0;
    end
    while ($fgets(text, fd) > 0) begin
      int value;
      text = trim(text);
      if (text.len() == 0) continue;
      if (text.len() >= 2 && text.substr(0, 1) == "//") begin
        header(text.substr(2, text.len() - 1));
        continue;
      end
      if ($sscanf(text, "%h", value) != 1 || value < 0 || value > 63) begin
        dmg_tb_log::fail($sformatf("case file %s: unparsed line '%s'", path, text));
        $fclose(fd);
        return 0;
      end
      read_values.push_back(byte'(value >= 32 ? value - 64 : value));
    end
    $fclose(fd);
    values = new[read_values.size()];
    foreach (read_values[k]) values[k] = read_values[k];
    if (m != M || length <= 0 || frames <= 0 || values.size() != frames * length * 2 * m) begin
      dmg_tb_log::fail($sformatf({"case file %s: header M=%0d L=%0d frames=%0d does not match ",
                                  "%0d values at M=%0d"}, path, m, length, frames,
                                 values.size(), M));
      return 0;
    end
    cursor = 0;
    return 1;
  endfunction

  // Next whole position of channel values, wrapping at the end of the file
  function void draw(int count, ref byte out[], input int offset);
    for (int k = 0; k < count; k++) begin
      out[offset + k] = values[cursor];
      cursor          = (cursor + 1) % values.size();
    end
  endfunction

  static function string trim(string text);
    int first = 0;
    int last  = text.len() - 1;
    while (first <= last && is_space(text[first])) first++;
    while (last >= first && is_space(text[last])) last--;
    return first > last ? "" : text.substr(first, last);
  endfunction

  static function bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // Header words are "key value", "key = value" or "key: value"
  function void header(string text);
    string words[$];
    string word = "";
    for (int k = 0; k < text.len(); k++) begin
      byte c = text[k];
      if (is_space(c) || c == "=" || c == ":" || c == ",") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) words.push_back(word);
    for (int k = 0; k + 1 < words.size(); k++) begin
      string key = words[k].tolower();
      string value = words[k + 1];
      if (key == "m") m = value.atoi();
      else if (key == "l") length = value.atoi();
      else if (key == "frames") frames = value.atoi();
      else if (key == "seed") seed = value.atoi();
      else if (key == "eb/n0" || key == "ebn0" || key == "ebn0_db") ebn0 = value.atoreal();
    end
  endfunction

  function string describe();
    return $sformatf("%s (Eb/N0 %.2f dB, %0d frames of L=%0d)", path, ebn0, frames, length);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Stimulus data
// -----------------------------------------------------------------------------
class dmg_tb_stimulus;
  dmg_tb_case cases[$];

  // +CASES=path[,path...]
  function bit load_plusarg();
    string list;
    string path = "";
    if (!$value$plusargs("CASES=%s", list)) return 1;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        if (path.len() > 0) begin
          dmg_tb_case one = new();
          if (!one.load(path)) return 0;
          cases.push_back(one);
          dmg_tb_log::note($sformatf("channel case %s", one.describe()));
        end
        path = "";
      end else begin
        path = {path, string'(list[k])};
      end
    end
    return 1;
  endfunction

  function bit has_noise();
    return cases.size() > 0;
  endfunction

  // Random codeword of the frame's set
  function void codeword(dmg_tb_set set, output position_t word[]);
    column_t info[] = new[set.L - set.tails()];
    foreach (info[t]) begin
      info[t] = '0;
      for (int k = 0; k < set.Z; k += 32) begin
        bit [31:0] bits = $urandom();
        for (int b = 0; b < 32 && k + b < set.Z; b++) info[t][k + b] = bits[b];
      end
    end
    dmg_code::encode(set.model_cfg(), info, word);
  endfunction

  // Channel value of a bit, the sign flipped where the codeword holds a 1.
  // A -32 flips to +31, because +32 does not fit six bits.
  static function byte signed_value(int value, bit one);
    if (!one) return byte'(value);
    return byte'(value == -32 ? 31 : -value);
  endfunction

  function void fill(dmg_tb_frame frame);
    position_t word[];
    int        count = frame.L() * BITS;
    int        magnitude;
    frame.llr = new[count];
    if (frame.data == DATA_NOISY && cases.size() == 0) begin
      dmg_tb_log::fail("noisy frame asked for without +CASES");
      frame.data = DATA_CODEWORD;
    end
    if (frame.data inside {DATA_NOISY, DATA_CODEWORD, DATA_SATURATED}) codeword(frame.set, word);
    case (frame.data)
      DATA_ZERO: begin
        foreach (frame.llr[k]) frame.llr[k] = 0;
      end
      DATA_RANDOM: begin
        foreach (frame.llr[k]) frame.llr[k] = byte'(pick(-32, 31));
      end
      DATA_SATURATED: begin
        foreach (frame.llr[k]) begin
          bit one = word[k / BITS][k % BITS];
          frame.llr[k] = one ? byte'($urandom_range(1) ? -32 : -31) : 8'sd31;
        end
      end
      DATA_NOISY: begin
        dmg_tb_case noise = cases[frame.noise_case % cases.size()];
        noise.draw(count, frame.llr, 0);
        foreach (frame.llr[k]) frame.llr[k] = signed_value(frame.llr[k], word[k / BITS][k % BITS]);
      end
      default: begin
        magnitude = pick(4, 31);
        foreach (frame.llr[k]) frame.llr[k] = signed_value(magnitude, word[k / BITS][k % BITS]);
      end
    endcase
  endfunction
endclass
