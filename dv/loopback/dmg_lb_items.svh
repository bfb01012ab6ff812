// =============================================================================
// dmg_lb_items.svh : frames followed end to end and the encoder set record
// =============================================================================

// -----------------------------------------------------------------------------
// Frame
// -----------------------------------------------------------------------------
class dmg_lb_frame;
  int        id;
  dmg_cfg    set;
  dmg_cfg    far_set;
  bit        new_set;
  column_t   info[];
  int        magnitude;

  // Information input
  longint    first_accept   = -1;
  longint    position0_done = -1;
  longint    accept_cycle[];
  int        last_index     = -1;
  longint    fill_cycle     = -1;
  bit        missing_last;
  bit        sent_all;

  // Coded output
  bit        started;
  bit        start_overdue;
  longint    sof_cycle      = -1;
  longint    cutoff_zero    = -1;
  int        start_slot;
  position_t word[];
  bit        complete;
  bit        truncated;

  // Line and far decoder. A replayed frame carries its information columns
  // as read from the recorded stream.
  column_t   replayed[];
  bit        clean          = 1;
  longint    far_sof        = -1;
  bit        far_lost;
  bit        far_dropped;
  int        positions_out;
  int        positions_compared;
  position_t far_word[];
  bit        far_unsat[];
  int        far_beats;

  function new(int id, int magnitude);
    this.id        = id;
    this.magnitude = magnitude;
    info           = new[L_MAX];
    accept_cycle   = new[L_MAX * INFO_BEATS];
    foreach (accept_cycle[k]) accept_cycle[k] = -1;
  endfunction

  function int L();
    return set.L;
  endfunction

  // Set of the far decoder, the coding set unless the far side runs another
  // W or I
  function dmg_cfg decoding();
    return far_set == null ? set : far_set;
  endfunction

  // Information beats of a position, Q = 4Z/M of the frame's set
  function int Q();
    return set.Q();
  endfunction

  // Beats are numbered in frame order, Q to a position
  function int index(int p, int b);
    return p * Q() + b;
  endfunction

  // Positions 0 to L-J carry information, the J-1 after them are tails
  function int info_positions();
    return set.L - set.J + 1;
  endfunction

  function bit tail(int t);
    return t >= info_positions();
  endfunction

  // ---------------------------------------------------------------------------
  // Information as the encoder must code it
  // ---------------------------------------------------------------------------
  // The cutoff of slot s is cycle P - 2 of slot s - 2 (Codec Specification
  // 11.2). Position 0 is cut off on the grid before the frame's start, whose
  // period the monitor records in cutoff_zero.
  function longint cutoff(int p);
    if (p == 0) return cutoff_zero;
    return sof_cycle + longint'(p - 1) * set.P - 2;
  endfunction

  // A beat is used when it was accepted by its cutoff
  function bit used(int p, int b);
    longint at = accept_cycle[index(p, b)];
    return at >= 0 && at <= cutoff(p);
  endfunction

  // A beat that is neither used nor zero filled by an early TLAST before its cutoff
  function bit late(int p, int b);
    if (used(p, b)) return 0;
    return !(last_index >= 0 && index(p, b) > last_index && fill_cycle <= cutoff(p));
  endfunction

  function column_t coded_column(int t);
    column_t column = '0;
    if (tail(t)) return column;
    if (replayed.size() > 0) return replayed[t];
    for (int b = 0; b < Q(); b++)
      if (used(t, b)) column[b * INFO_LANES +: INFO_LANES] = info[t][b * INFO_LANES +: INFO_LANES];
    return column;
  endfunction

  function void coded_info(output column_t columns[]);
    columns = new[info_positions()];
    foreach (columns[t]) columns[t] = coded_column(t);
  endfunction

  function int late_beats();
    int count = 0;
    for (int p = 0; p < info_positions(); p++)
      for (int b = 0; b < Q(); b++) count += late(p, b);
    return count;
  endfunction

  // Beats of positions 0 to L-J that were sent
  function int sent_beats();
    int count = 0;
    foreach (accept_cycle[k]) count += accept_cycle[k] >= 0;
    return count;
  endfunction

  function string describe();
    return $sformatf("frame %0d (%s%s)", id, set == null ? "no set" : set.describe(),
                     new_set ? ", new set" : "");
  endfunction
endclass

// -----------------------------------------------------------------------------
// Encoder sets as the bench applied them
// -----------------------------------------------------------------------------
// A frame takes the newest set whose APPLY_ENC completed at least one cycle
// before its first information beat was accepted (Codec Specification 11.4).
class dmg_lb_sets;
  dmg_cfg active;
  dmg_cfg applies[$];
  longint apply_cycles[$];

  function new();
    active = new();
  endfunction

  function void on_reset();
    active.set_reset();
    applies.delete();
    apply_cycles.delete();
  endfunction

  function void record(dmg_cfg set, longint cycle);
    if (dmg_lb_build::code(set) != CODE_OK) return;
    applies.push_back(set.copy());
    apply_cycles.push_back(cycle);
  endfunction

  // Set of a frame whose first beat was accepted in cycle n, and whether it was new
  function dmg_cfg take(longint n, output bit new_set);
    new_set = 0;
    while (apply_cycles.size() > 0 && apply_cycles[0] <= n - 1) begin
      active = applies.pop_front();
      void'(apply_cycles.pop_front());
      new_set = 1;
    end
    return active.copy();
  endfunction
endclass
