// =============================================================================
// dmg_model_encoder.svh : cycle model of the variant A streaming encoder
// =============================================================================

typedef class dmg_model;

// -----------------------------------------------------------------------------
// One encoder frame, from its first information beat to its last coded beat
// -----------------------------------------------------------------------------
class dmg_enc_frame;
  dmg_cfg    cfg;
  bit        new_set;
  longint    start;
  column_t   info[];
  bit        present[][INFO_BEATS];
  bit        stored[][INFO_BEATS];
  bit        taken[];
  position_t word[];

  function new(dmg_cfg cfg, bit new_set);
    this.cfg     = cfg.copy();
    this.new_set = new_set;
    start        = -1;
    info         = new[info_positions()];
    present      = new[info_positions()];
    stored       = new[info_positions()];
    taken        = new[cfg.L];
    word         = new[cfg.L];
    foreach (info[p]) info[p] = '0;
    foreach (word[p]) word[p] = '0;
  endfunction

  // Positions 0 to L-J carry information
  function int info_positions();
    return cfg.L - cfg.tails();
  endfunction

  // Information beats of a position, Q
  function int info_beats();
    return cfg.Q();
  endfunction

  function bit position_ready(int p);
    for (int b = 0; b < info_beats(); b++)
      if (!present[p][b]) return 0;
    return 1;
  endfunction

  function int last_slot();
    return int'(start) + cfg.L - 1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Encoder of dmg_codec_top
// -----------------------------------------------------------------------------
// Cycle numbers are those of the coded output port. step() takes the inputs
// of one cycle, predict() sets the expected TREADY and coded beat of the
// next one after the register file has ended the cycle.
class dmg_encoder;
  localparam int BUFFER = 8;
  localparam int AHEAD  = 3;

  // Grid
  longint        first_slot;
  longint        slot;
  int            phase;
  int            period;
  int            next_period;
  longint        period_slot;

  // Input side
  bit            ready;
  dmg_enc_frame  input_frame;
  int            input_position;
  int            input_beat;
  bit            dropping;
  int            buffered;

  // Frames in flight and the previous one
  dmg_enc_frame  running;
  dmg_enc_frame  waiting;
  dmg_cfg        previous_cfg;
  longint        previous_last;

  // Coded content of the running slot and of the two after it
  bit            slot_valid[AHEAD];
  position_t     slot_word[AHEAD];
  bit            slot_first[AHEAD];
  bit            slot_last[AHEAD];
  bit            slot_new_set[AHEAD];
  dmg_cfg        slot_set[AHEAD];
  int            slot_position[AHEAD];

  function new();
    previous_cfg = new();
    reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void reset();
    previous_cfg.set_reset();
    first_slot     = longint'(L_RESET + ENC_GAP);
    slot           = 0;
    phase          = 0;
    period         = previous_cfg.P;
    next_period    = period;
    period_slot    = -1;
    ready          = 0;
    input_frame    = null;
    input_position = 0;
    input_beat     = 0;
    dropping       = 0;
    buffered       = 0;
    running        = null;
    waiting        = null;
    previous_last  = -1;
    foreach (slot_valid[k]) slot_valid[k] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // ENC_ERR lands one cycle after the beat or cutoff, the counters two
  function void step(dmg_model model, longint now, bit info_valid, bit [INFO_LANES-1:0] info_data,
                     bit info_last);
    int late = 0;
    int last_error = 0;
    int irq_slot;
    int count_slot;

    if (info_valid && ready) accept(model, info_data, info_last, last_error);
    if (phase == period - 2) cutoff(late);

    irq_slot   = model.land(now, 1);
    count_slot = model.land(now, 2);
    if (late != 0 || last_error != 0) model.due_irq[irq_slot][IRQ_ENC_ERR] = 1;
    model.due_increment[count_slot][CNT_ENC_LATE] += longint'(late);
    model.due_increment[count_slot][CNT_ENC_LAST] += longint'(last_error);

    advance();
  endfunction

  // ---------------------------------------------------------------------------
  // Information input
  // ---------------------------------------------------------------------------
  function void accept(dmg_model model, bit [INFO_LANES-1:0] data, bit last, inout int last_error);
    dmg_enc_frame frame;
    bit           due_last;

    if (dropping) begin
      if (last) dropping = 0;
      return;
    end

    // First beat of a frame: the set pending before this cycle, or the last one
    if (input_frame == null) begin
      if (model.enc_pending_valid) begin
        input_frame = new(model.enc_pending, 1);
        model.enc_pending_valid = 0;
      end else begin
        input_frame = new(model.enc_applied, 0);
      end
      model.enc_applied = input_frame.cfg.copy();
      waiting           = input_frame;
      input_position    = 0;
      input_beat        = 0;
    end

    frame = input_frame;

    // A beat whose cutoff has passed is late and dropped
    if (!frame.taken[input_position]) begin
      for (int i = 0; i < INFO_LANES; i++) frame.info[input_position][input_beat * INFO_LANES + i] = data[i];
      frame.present[input_position][input_beat] = 1;
      frame.stored[input_position][input_beat]  = 1;
      buffered++;
    end

    due_last = input_position == frame.info_positions() - 1 && input_beat == frame.info_beats() - 1;
    if (last && !due_last) begin
      last_error++;
      zero_fill(frame);
      input_frame = null;
    end else if (due_last) begin
      if (!last) begin
        last_error++;
        dropping = 1;
      end
      input_frame = null;
    end else begin
      input_beat++;
      if (input_beat == frame.info_beats()) begin
        input_beat = 0;
        input_position++;
      end
    end
  endfunction

  // Beats after an early TLAST are present as zero, except where a cutoff passed
  function void zero_fill(dmg_enc_frame frame);
    for (int p = input_position; p < frame.info_positions(); p++) begin
      if (frame.taken[p]) continue;
      for (int b = (p == input_position) ? input_beat + 1 : 0; b < frame.info_beats(); b++)
        frame.present[p][b] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cutoff of the slot after the next
  // ---------------------------------------------------------------------------
  // The cutoff of slot s is cycle P_E-2 of slot s-2, and the parity of s is
  // formed in slot s-1. A new P holds from cycle 0 of the frame's first slot.
  function void cutoff(inout int late);
    longint next = slot + 2;

    slot_valid[2] = 0;
    if (running != null && next > longint'(running.last_slot())) running = null;

    if (running != null) begin
      take(running, int'(next - running.start), late);
      return;
    end

    if (waiting == null || !waiting.position_ready(0)) return;
    if (next < first_slot) return;
    if (!waiting.cfg.same_grid(previous_cfg) && next < previous_last + longint'(ENC_GAP + 1)) return;

    // Frame start
    running       = waiting;
    waiting       = null;
    running.start = next;
    next_period   = running.cfg.P;
    period_slot   = next;
    previous_cfg  = running.cfg.copy();
    previous_last = longint'(running.last_slot());
    take(running, 0, late);
  endfunction

  // Position p takes its beats, and its parity is formed for the next slot
  function void take(dmg_enc_frame frame, int p, inout int late);
    bit tail = p >= frame.info_positions();

    int  z    = frame.cfg.Z;
    column_t check;

    if (!tail) begin
      for (int b = 0; b < frame.info_beats(); b++) begin
        if (frame.stored[p][b]) buffered--;
        if (!frame.present[p][b]) late++;
      end
      for (int r = 0; r < z; r++) frame.word[p][r] = frame.info[p][r];
    end
    frame.taken[p] = 1;
    check = parity(frame, p);
    for (int k = 0; k < z; k++) frame.word[p][z + k] = check[k];

    slot_valid[2]    = 1;
    slot_word[2]     = frame.word[p];
    slot_first[2]    = p == 0;
    slot_last[2]     = p == frame.cfg.L - 1;
    slot_new_set[2]  = frame.new_set;
    slot_set[2]      = frame.cfg;
    slot_position[2] = p;
  endfunction

  // Row block p solved for the parity column of position p, modulo Z
  static function column_t parity(dmg_enc_frame frame, int p);
    int      z       = frame.cfg.Z;
    int      phase_p = p % frame.cfg.T;
    column_t sigma   = '0;
    for (int j = 0; j < frame.cfg.J; j++) begin
      if (p - j < 0) break;
      for (int c = 0; c < COLS; c++) begin
        column_t column = '0;
        if (j == 0 && c == 1) continue;
        for (int r = 0; r < z; r++) column[r] = frame.word[p - j][c * z + r];
        sigma ^= rotate_down(column, frame.cfg.shift[(p - j) % frame.cfg.T][j][c], z);
      end
    end
    return rotate_up(sigma, frame.cfg.shift[phase_p][0][1], z);
  endfunction

  // Lane r of the result is lane (r + s) mod Z of the column
  static function column_t rotate_down(column_t column, int s, int z);
    column_t result = '0;
    for (int r = 0; r < z; r++) result[r] = column[(r + s) % z];
    return result;
  endfunction

  // Lane k of the result is lane (k - s) mod Z of the column
  static function column_t rotate_up(column_t column, int s, int z);
    column_t result = '0;
    for (int k = 0; k < z; k++) result[k] = column[(k + z - s % z) % z];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Grid
  // ---------------------------------------------------------------------------
  function void advance();
    phase++;
    if (phase < period) return;
    phase = 0;
    slot++;
    if (slot == period_slot) period = next_period;
    for (int k = 0; k < AHEAD - 1; k++) begin
      slot_valid[k]    = slot_valid[k + 1];
      slot_word[k]     = slot_word[k + 1];
      slot_first[k]    = slot_first[k + 1];
      slot_last[k]     = slot_last[k + 1];
      slot_new_set[k]  = slot_new_set[k + 1];
      slot_set[k]      = slot_set[k + 1];
      slot_position[k] = slot_position[k + 1];
    end
    slot_valid[AHEAD-1] = 0;
  endfunction

  // Full word of the position in the coded-output slot, punctured parity
  // beats included, for H c = 0 and the parity check of a testbench
  function bit slot_content(output int position, output position_t word, output dmg_cfg set);
    position = slot_position[0];
    word     = slot_word[0];
    set      = slot_set[0];
    return slot_valid[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Ports of the next cycle
  // ---------------------------------------------------------------------------
  function void predict(dmg_model model);
    bit held = input_frame == null && !dropping && (!model.enc_en || waiting != null);
    int beat;

    ready                 = dropping || (buffered < BUFFER && !held);
    model.exp_info_ready  = ready;
    model.exp_coded_valid = 0;
    model.exp_coded_data  = '0;
    model.exp_coded_user  = '0;
    model.exp_coded_last  = 0;

    // Every parity beat is in the word, and only the sent ones go out
    if (!slot_valid[0]) return;
    beat = slot_set[0].beat_at(slot_position[0], phase);
    if (beat < 0) return;
    model.exp_coded_valid = 1;
    model.exp_coded_data  = slot_word[0][beat * LANES +: LANES];
    model.exp_coded_user  = {slot_first[0] && slot_new_set[0] && phase == 0, slot_first[0] && phase == 0};
    model.exp_coded_last  = slot_last[0] && phase == slot_set[0].slot_beats(slot_position[0]) - 1;
  endfunction
endclass
