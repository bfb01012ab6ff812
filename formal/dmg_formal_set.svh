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

// First failed rule of the refused-set table for the set above, restated from
// the specification and not taken from the register file, or 0. Both J are
// checked, because the J = 3/4 tasks switch J from frame to frame.
function automatic int unsigned formal_set_code(input int unsigned w, input int unsigned i,
                                                input int unsigned p, input int unsigned l,
                                                input int unsigned t, input int unsigned j,
                                                input int unsigned z);
  int unsigned steps_w;
  int unsigned spacing_w;
  int unsigned quarters;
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
  quarters = 4 * z / M;
  if (4 * quarters > p) return 11;
  return 0;
endfunction
