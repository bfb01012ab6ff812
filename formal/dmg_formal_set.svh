// =============================================================================
// dmg_formal_set.svh : fixed set under proof and its range check
// =============================================================================

// Included inside a harness that imports dmg_pkg.

// The shipped table folded below Z, which leaves it unchanged at Z = M
function automatic cfg_t formal_set(input int unsigned w, input int unsigned i,
                                    input int unsigned p, input int unsigned l,
                                    input int unsigned t, input int unsigned j,
                                    input int unsigned z);
  cfg_t        set;
  int unsigned size;

  size = (z == 0) ? M : z;
  set  = CFG_RESET;
  for (int e = 0; e < T_MAX; e++) begin
    for (int k = 0; k < DL; k++) begin
      for (int c = 0; c < COLS; c++) begin
        set.shifts[e][k][c] = shift_t'(int'(CFG_RESET.shifts[e][k][c]) % size);
      end
    end
  end
  set.z = Z_W'(z);
  set.j = J_W'(j);
  set.t = T_W'(t);
  set.l = L_W'(l);
  set.p = P_W'(p);
  set.i = I_W'(i);
  set.w = W_W'(w);
  return set;
endfunction

// Rules 11 and 12 of the refused-set table, which alone read the masks. It
// is also evaluated on free masks, so it has no early return.
function automatic int unsigned formal_mask_code(input int unsigned p, input int unsigned z,
                                                 input punct_set_t pm);
  int unsigned quarters;
  int unsigned sent;
  int unsigned sent_max;
  logic        all_punctured;

  // Parity beats sent by each phase, the 2Q parity beats less those whose
  // mask bit is set. Bits at and above 2Q are ignored.
  quarters      = 4 * z / M;
  sent_max      = 0;
  all_punctured = 1'b0;
  for (int q = 0; q < PHASES; q++) begin
    sent = 0;
    for (int n = 0; n < PARITY_BEATS; n++) begin
      if ((n < 2 * int'(quarters)) && !pm[q][n]) sent = sent + 1;
    end
    if (sent > sent_max) sent_max = sent;
    if (sent == 0) all_punctured = 1'b1;
  end
  if ((p < 3 * quarters) || (p < 2 * quarters + sent_max)) begin
    return 11;
  end else if (all_punctured) begin
    return 12;
  end else begin
    return 0;
  end
endfunction

// First failed rule of the refused-set table for the set above with the masks
// pm, restated from the specification and not taken from the register file,
// or 0. Both J are checked, because the J = 3/4 tasks switch J from frame to
// frame. Every mask is checked whatever L.
function automatic int unsigned formal_set_code(input int unsigned w, input int unsigned i,
                                                input int unsigned p, input int unsigned l,
                                                input int unsigned t, input int unsigned j,
                                                input int unsigned z, input punct_set_t pm);
  int unsigned steps_w;
  int unsigned spacing_w;
  cfg_t        set;

  // Issue steps of a pass and pass spacing at R row processors
  steps_w   = (w + R - 1) / R;
  spacing_w = (steps_w > D) ? steps_w : D;
  set       = formal_set(w, i, p, l, t, j, z);
  if ((w < W_MIN) || (w > W_MAX)) return 1;
  if ((i < 1) || (i > I_MAX)) return 2;
  if ((p < P_MIN) || (p > P_MAX)) return 3;
  if ((l < L_MIN) || (l > L_MAX)) return 4;
  if ((t < 1) || (t > T_MAX)) return 5;
  if ((i - 1) * spacing_w + steps_w > p) return 6;
  if ((i - 1) * spacing_w + D > p - 1) return 7;
  if ((j < J_MIN) || (j > J_MAX)) return 8;
  if ((z == 0) || (z > M) || ((4 * z) % M != 0)) return 9;
  for (int e = 0; e < int'(t); e++) begin
    for (int k = 0; k < J_MAX; k++) begin
      for (int c = 0; c < COLS; c++) begin
        if (int'(set.shifts[e][k][c]) >= int'(z)) return 10;
      end
    end
  end

  return formal_mask_code(p, z, pm);
endfunction

// Masks that send one parity beat in every phase, the fewest that a set can
// send, so a set that refuses them refuses every mask
localparam punct_set_t FORMAL_FEWEST = {PHASES{~punct_t'(1)}};
