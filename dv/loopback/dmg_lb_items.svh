// =============================================================================
// dmg_lb_items.svh : frames followed end to end and the encoder set record
// =============================================================================

// -----------------------------------------------------------------------------
// Frame
// -----------------------------------------------------------------------------
class dmg_lb_frame;
  int        id;
  dmg_cfg    set;
  bit        new_set;
  column_t   info[];
  int        magnitude;

  // Information input
  longint    first_accept   = -1;
  longint    position0_done = -1;
  bit        sent_all;

  // Coded output
  bit        started;
  longint    sof_cycle      = -1;
  int        start_slot;
  position_t word[];
  bit        complete;
  bit        truncated;

  // Line and far decoder
  bit        clean          = 1;
  longint    far_sof        = -1;
  bit        far_lost;
  int        positions_out;
  int        positions_compared;

  function new(int id, int magnitude);
    this.id        = id;
    this.magnitude = magnitude;
    info           = new[L_MAX - TAILS];
  endfunction

  function int L();
    return set.L;
  endfunction

  // Information columns of positions 0 to L-4 as the source sent them
  function void sent_info(output column_t columns[]);
    columns = new[set.L - TAILS];
    foreach (columns[t]) columns[t] = info[t];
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
    if (set.code() != CODE_OK) return;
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
