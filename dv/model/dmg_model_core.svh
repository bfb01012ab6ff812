// =============================================================================
// dmg_model_core.svh : cycle-accurate model of the decoder tops
// =============================================================================

class dmg_position_record;
  int       frame;
  int       position;
  longint   reference_cycle;
  longint   output_cycle;
  bit [3:0] user;
  int       unsatisfied;
  int       corrected;
endclass

// Early-stopping API, counts since construction: issued_of(f) and
// skipped_of(f) by the frame number of the records, total_issued and
// total_skipped, processor_issued[p] (valid issues alone), step_issued and
// step_skipped (bit p, of the cycle last ticked), settled(row) and
// settled_count() for the bits after the cycle last ticked, and the events in
// order through num_es_events(), get_es_event(k) and es_event_count[kind].
// Row blocks are numbered on the grid of the running frames, as slots are.
//
// Register changes land at the delays of the Deming-LDPC Interface, section
// 4.6, counted from the line, output or access cycle of their event. Two
// changes that the interface does not order are settled here: a drop in the
// last cycle before idle lands with the idle event, and DEC_WAIT then reads 0
// because the decoder is idle; a start of frame accepted in the idle cycle
// clears DEC_IDLE one cycle after the idle event set it.
class dmg_model;
  localparam int LONGEST_DELAY    = 3;
  localparam int DELAY_RING       = LONGEST_DELAY + 1;

  // The variant A encoder, its ports and its registers are in dmg_encoder
  localparam bit ENCODER_MODELLED = 1;

  // ---------------------------------------------------------------------------
  // Expected port values
  // ---------------------------------------------------------------------------
  bit [31:0]           exp_prdata;
  bit                  exp_pslverr;
  bit                  exp_soft_valid;
  bit [LANES*8-1:0]    exp_soft_data;
  bit [3:0]            exp_soft_user;
  bit                  exp_soft_last;
  bit                  exp_hard_valid;
  bit [M/4-1:0]        exp_hard_data;
  bit [3:0]            exp_hard_user;
  bit                  exp_hard_last;
  bit                  exp_info_ready;
  bit                  exp_coded_valid;
  bit [LANES-1:0]      exp_coded_data;
  bit [1:0]            exp_coded_user;
  bit                  exp_coded_last;
  bit                  exp_irq;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  longint unsigned     cycle;
  int                  positions_out;
  int                  frames_accepted;
  dmg_position_record  records[$];
  bit                  variant_a;
  bit                  bus_armed;

  // Row processors of the modelled decoder, the build's R unless given
  int                  rows;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  bit                  dec_en;
  bit                  enc_en;
  bit                  sync_set;
  bit [IRQ_BITS-1:0]   irq_status;
  bit [IRQ_BITS-1:0]   irq_enable;
  bit [3:0]            dec_code;
  bit [3:0]            enc_code;
  longint              counters[COUNTERS];
  dmg_cfg              shadow;
  dmg_cfg              applied;
  dmg_cfg              pending;
  bit                  pending_valid;
  dmg_cfg              enc_applied;
  dmg_cfg              enc_pending;
  bit                  enc_pending_valid;

  // Decoder state as the registers show it
  bit                  shown_idle;
  bit                  shown_wait;
  bit                  shown_pending;
  dmg_cfg              shown_active;

  // Changes due to land, indexed by landing cycle modulo DELAY_RING
  longint              due_increment[DELAY_RING][COUNTERS];
  bit [IRQ_BITS-1:0]   due_irq[DELAY_RING];
  bit                  due_busy[DELAY_RING];
  bit                  due_idle[DELAY_RING];
  bit                  due_wait[DELAY_RING];
  bit                  due_take[DELAY_RING];
  dmg_cfg              due_active[DELAY_RING];

  // Accesses of this cycle, landing in the next
  bit [31:0]           clear_mask[COUNTERS];
  bit [IRQ_BITS-1:0]   irq_clear;
  bit                  write_now;
  int                  write_addr;
  bit [31:0]           write_data;
  bit [3:0]            write_strb;
  bit                  apply_dec_now;
  int                  apply_dec_code;
  dmg_cfg              apply_dec_set;
  bit                  apply_dec_taken;
  bit                  apply_enc_now;
  int                  apply_enc_code;
  bit                  pending_taken;

  // ---------------------------------------------------------------------------
  // Grid and frames
  // ---------------------------------------------------------------------------
  bit                  idle;
  bit                  dropping;
  bit                  claim;
  int                  slot;
  int                  phase;
  longint              origin;
  int                  last_position;

  // Three frames can be in flight with R = 2 (L = 16 at W = 16), one spare
  localparam int FRAMES = 4;
  bit                  frame_valid[FRAMES];
  int                  frame_start[FRAMES];
  int                  frame_number[FRAMES];
  dmg_cfg              frame_cfg[FRAMES];
  int                  frame_next;

  // ---------------------------------------------------------------------------
  // Datapath state
  // ---------------------------------------------------------------------------
  dmg_engine           engine;
  dmg_encoder          encoder;
  byte                 line_llr[2 * BITS];
  byte                 channel[NB_MOST * BITS];
  bit                  position_cadence[NB_MOST];
  byte                 exit_post[2 * BITS];
  byte                 hard[DL * BITS];
  bit                  exit_valid[2];
  int                  exit_position[2];
  int                  exit_frame[2];
  int                  exit_t[2];
  bit                  exit_tail[2];
  bit                  exit_last[2];
  bit                  exit_cadence[2];
  int                  exit_unsat[2];
  int                  exit_corrected[2];
  int                  exit_quarters[2];
  dmg_cfg              exit_set[2];
  longint              exit_reference[2];

  // ---------------------------------------------------------------------------
  // Early stopping
  // ---------------------------------------------------------------------------
  // Issues of the slots whose passes are still under way, indexed by slot
  // modulo ES_SLOTS, for the mid-pass event
  localparam int ES_SLOTS = 4;
  localparam int ISSUE_BUBBLE  = 0;
  localparam int ISSUE_VALID   = 1;
  localparam int ISSUE_SKIPPED = 2;

  dmg_settle           settle;
  bit                  es_drop;
  bit                  es_drop_due;
  int                  es_owner[ES_SLOTS];
  int                  es_issued[ES_SLOTS][I_MAX];
  bit                  es_cut[ES_SLOTS][I_MAX];

  longint              frame_issued[int];
  longint              frame_skipped[int];
  longint              total_issued;
  longint              total_skipped;
  longint              processor_issued[R_MOST];
  bit [R_MOST-1:0]     step_issued;
  bit [R_MOST-1:0]     step_skipped;
  dmg_es_event         es_events[$];
  longint              es_event_count[ES_KINDS];

  function new(bit variant_a, int rows = R_BUILD);
    if ((M & (M - 1)) != 0 || M < 8) $fatal(1, "dmg_model: M = %0d is not a power of two", M);
    if (rows < 1 || rows > R_MOST) $fatal(1, "dmg_model: R = %0d", rows);
    this.variant_a = variant_a;
    this.rows      = rows;
    shadow         = new(rows);
    applied        = new(rows);
    pending        = new(rows);
    enc_applied    = new(rows);
    enc_pending    = new(rows);
    shown_active   = new(rows);
    foreach (frame_cfg[f]) frame_cfg[f] = new(rows);
    engine         = new();
    settle         = new();
    encoder        = new();
    cycle          = 0;
    positions_out  = 0;
    frames_accepted = 0;
    total_issued   = 0;
    total_skipped  = 0;
    foreach (processor_issued[p]) processor_issued[p] = 0;
    foreach (es_event_count[k]) es_event_count[k] = 0;
    reset_state();
    clear_outputs();
  endfunction

  function int num_records();
    return records.size();
  endfunction

  function dmg_position_record get_record(int k);
    return records[k];
  endfunction

  function longint issued_of(int frame);
    return frame_issued.exists(frame) ? frame_issued[frame] : 0;
  endfunction

  function longint skipped_of(int frame);
    return frame_skipped.exists(frame) ? frame_skipped[frame] : 0;
  endfunction

  function int num_es_events();
    return es_events.size();
  endfunction

  function dmg_es_event get_es_event(int k);
    return es_events[k];
  endfunction

  function bit settled(int row);
    return settle.is_set(row);
  endfunction

  function int settled_count();
    return settle.settled_count();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void reset_state();
    dec_en            = 1;
    enc_en            = variant_a;
    sync_set          = 0;
    irq_status        = '0;
    irq_enable        = '0;
    dec_code          = 4'(CODE_NONE);
    enc_code          = 4'(CODE_NONE);
    foreach (counters[k]) counters[k] = 0;
    shadow.set_reset();
    applied.set_reset();
    enc_applied.set_reset();
    pending_valid     = 0;
    enc_pending_valid = 0;
    shown_idle        = 1;
    shown_wait        = 0;
    shown_pending     = 0;
    shown_active.set_reset();
    foreach (due_irq[r]) forget(r);
    idle              = 1;
    dropping          = 0;
    claim             = 0;
    slot              = 0;
    phase             = 0;
    origin            = 0;
    last_position     = 0;
    invalidate_frames();
    engine.drop_pending();
    settle.clear_all();
    es_drop     = 0;
    es_drop_due = 0;
    foreach (es_owner[k]) es_owner[k] = -1;
    step_issued  = '0;
    step_skipped = '0;
    encoder.reset();
  endfunction

  function void invalidate_frames();
    foreach (frame_valid[f]) frame_valid[f] = 0;
    exit_valid[0] = 0;
    exit_valid[1] = 0;
  endfunction

  function void clear_outputs();
    exp_soft_valid  = 0;
    exp_soft_data   = '0;
    exp_soft_user   = '0;
    exp_soft_last   = 0;
    exp_hard_valid  = 0;
    exp_hard_data   = '0;
    exp_hard_user   = '0;
    exp_hard_last   = 0;
    exp_info_ready  = 0;
    exp_coded_valid = 0;
    exp_coded_data  = '0;
    exp_coded_user  = '0;
    exp_coded_last  = 0;
    exp_irq         = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Landing of register changes
  // ---------------------------------------------------------------------------
  function void forget(int r);
    for (int k = 0; k < COUNTERS; k++) due_increment[r][k] = 0;
    due_irq[r]    = '0;
    due_busy[r]   = 0;
    due_idle[r]   = 0;
    due_wait[r]   = 0;
    due_take[r]   = 0;
    due_active[r] = null;
  endfunction

  // Ring index of a change that lands delay cycles after the reference cycle
  function int land(longint reference, int delay);
    longint at = reference + longint'(delay);
    if (at <= longint'(cycle) || at > longint'(cycle) + LONGEST_DELAY)
      $fatal(1, "dmg_model: change for cycle %0d scheduled in cycle %0d", at, cycle);
    return int'(at % DELAY_RING);
  endfunction

  // ---------------------------------------------------------------------------
  // One clock cycle
  // ---------------------------------------------------------------------------
  // The exp_ values after tick(n) hold for cycle n + 1 provided rst_n stays
  // high in it. Reset is asynchronous: a cycle with rst_n low expects every
  // valid and irq low, whatever was predicted.
  function void tick(bit rst_n,
                     bit line_valid, bit [LANES*6-1:0] line_data, bit [1:0] line_user, bit line_last,
                     bit psel, bit penable, bit pwrite, bit [11:0] paddr, bit [31:0] pwdata, bit [3:0] pstrb,
                     bit info_valid, bit [M/4-1:0] info_data, bit info_last);
    longint now = longint'(cycle);

    if (!rst_n) begin
      reset_state();
      clear_outputs();
      bus_armed  = 0;
      if (variant_a) encoder.predict(this);
      exp_prdata  = '0;
      exp_pslverr = 0;
      cycle++;
      return;
    end

    foreach (clear_mask[k]) clear_mask[k] = '0;
    irq_clear       = '0;
    write_now       = 0;
    apply_dec_now   = 0;
    apply_dec_taken = 0;
    apply_enc_now   = 0;
    pending_taken   = 0;

    // An access phase whose setup phase fell in reset has no effect
    bus_access(psel && penable && bus_armed, pwrite, paddr, pwdata, pstrb);
    bus_armed    = 1;
    step_issued  = '0;
    step_skipped = '0;
    es_drop_due  = es_drop;
    es_drop      = 0;
    line_step(now, line_valid, line_data, line_user, line_last);
    if (!idle) datapath_step(now);
    if (variant_a) encoder.step(this, now, info_valid, info_data, info_last);
    end_of_cycle(now);
    advance();
    predict(now + 1);
    if (variant_a) encoder.predict(this);
    cycle++;
  endfunction

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  function bit [31:0] read_value(int word, output bit error);
    error = 0;
    if (word >= ADDR_TABLE && word < ADDR_TABLE + 4 * 32)
      return 32'(shadow.entry((word - ADDR_TABLE) / 4));
    if (word >= ADDR_COUNTERS && word < ADDR_COUNTERS + 4 * COUNTERS) begin
      int k = (word - ADDR_COUNTERS) / 4;
      if (!variant_a && (k == CNT_ENC_LATE || k == CNT_ENC_LAST)) return '0;
      return 32'(counters[k]);
    end
    case (word)
      ADDR_ID:            return ID_VALUE;
      ADDR_PARAM:         return 32'(M) | (32'(D) << 16) | (32'((8 * rows) % 16) << 20) | (32'(variant_a) << 24);
      ADDR_CTRL:          return {29'd0, sync_set, enc_en && variant_a, dec_en};
      ADDR_COMMAND:       return '0;
      ADDR_STATUS:        return status_value();
      ADDR_IRQ_STATUS:    return 32'(irq_status);
      ADDR_IRQ_ENABLE:    return 32'(irq_enable);
      ADDR_VERSION:       return VERSION_VALUE;
      ADDR_CFG_W:         return 32'(shadow.W);
      ADDR_CFG_I:         return 32'(shadow.I);
      ADDR_CFG_P:         return 32'(shadow.P);
      ADDR_CFG_L:         return 32'(shadow.L);
      ADDR_CFG_T:         return 32'(shadow.T);
      ADDR_CFG_J:         return 32'(shadow.J);
      ADDR_CFG_Z:         return 32'(shadow.Z);
      ADDR_CFG_ES:        return 32'(shadow.ES);
      ADDR_DEC_ACTIVE:    return active_value(shown_active);
      ADDR_DEC_ACTIVE_L:  return active_l_value(shown_active);
      ADDR_ENC_ACTIVE:    return variant_a ? active_value(enc_applied) : '0;
      ADDR_ENC_ACTIVE_L:  return variant_a ? active_l_value(enc_applied) : '0;
      ADDR_CAPABILITY:    return 32'(rows) | (32'(8 * rows) << 8) | (32'(M) << 16);
      ADDR_CFG_PM:        return masks_value(shadow);
      ADDR_DEC_ACTIVE_PM: return masks_value(shown_active);
      ADDR_ENC_ACTIVE_PM: return variant_a ? masks_value(enc_applied) : '0;
      default: begin
        error = 1;
        return '0;
      end
    endcase
  endfunction

  // W[4] sits in bit 11, so W below 16 reads as in release 1.2
  function bit [31:0] active_value(dmg_cfg set);
    return 32'(set.W % 16) | (32'(set.I) << 4) | (32'(set.T) << 8) | (32'(set.W / 16 % 2) << 11) |
           (32'(set.J) << 12) | (32'(set.ES % 2) << 15) | (32'(set.P) << 16);
  endfunction

  function bit [31:0] active_l_value(dmg_cfg set);
    return 32'(set.L) | (32'(set.Z) << 16);
  endfunction

  function bit [31:0] masks_value(dmg_cfg set);
    bit [31:0] value = '0;
    for (int q = 0; q < PHASES; q++) value[8 * q +: 8] = 8'(set.PM[q]);
    return value;
  endfunction

  // An idle variant B keeps ENC_CODE at NONE, as after reset
  function bit [31:0] status_value();
    return 32'(dec_code) | (32'(enc_code) << 4) | (32'(shown_pending) << 8) |
           (32'(enc_pending_valid && variant_a) << 9) | (32'(shown_idle) << 10) | (32'(shown_wait) << 11);
  endfunction

  function bit read_only(int word);
    return word == ADDR_ID || word == ADDR_PARAM || word == ADDR_STATUS || word == ADDR_VERSION ||
           word == ADDR_DEC_ACTIVE || word == ADDR_DEC_ACTIVE_L ||
           word == ADDR_ENC_ACTIVE || word == ADDR_ENC_ACTIVE_L || word == ADDR_CAPABILITY ||
           word == ADDR_DEC_ACTIVE_PM || word == ADDR_ENC_ACTIVE_PM;
  endfunction

  function void bus_access(bit access, bit pwrite, bit [11:0] paddr, bit [31:0] pwdata, bit [3:0] pstrb);
    int        word = int'({paddr[11:2], 2'b00});
    bit        error;

    exp_prdata  = '0;
    exp_pslverr = 0;
    if (!access) return;

    if (!pwrite) begin
      exp_prdata  = read_value(word, error);
      exp_pslverr = error;
      return;
    end

    void'(read_value(word, error));
    if (error || read_only(word)) begin
      exp_pslverr = 1;
      return;
    end

    write_now  = 1;
    write_addr = word;
    write_data = pwdata;
    write_strb = pstrb;

    // The APPLY check and capture belong to this cycle, the pending set to the next
    if (word == ADDR_COMMAND && pstrb[0]) begin
      if (pwdata[0]) begin
        apply_dec_now  = 1;
        apply_dec_code = shadow.code();
        apply_dec_set  = shadow.copy();
      end
      if (pwdata[1] && variant_a) begin
        apply_enc_now  = 1;
        apply_enc_code = shadow.code();
      end
    end
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value = old;
    for (int b = 0; b < 4; b++)
      if (strb[b]) value[8 * b +: 8] = data[8 * b +: 8];
    return value;
  endfunction

  // Register writes, honouring PSTRB byte by byte
  function void register_write();
    bit [31:0] value;
    if (!write_now) return;

    if (write_addr >= ADDR_TABLE && write_addr < ADDR_TABLE + 4 * 32) begin
      int n = (write_addr - ADDR_TABLE) / 4;
      value = merge(32'(shadow.entry(n)), write_data, write_strb);
      shadow.set_entry(n, int'(value[SHIFT_W-1:0]));
      return;
    end

    // A write clears a counter, whatever the strobes
    if (write_addr >= ADDR_COUNTERS && write_addr < ADDR_COUNTERS + 4 * COUNTERS) begin
      int k = (write_addr - ADDR_COUNTERS) / 4;
      if (variant_a || (k != CNT_ENC_LATE && k != CNT_ENC_LAST)) clear_mask[k] = '1;
      return;
    end

    case (write_addr)
      ADDR_CTRL: begin
        value    = merge({29'd0, sync_set, enc_en, dec_en}, write_data, write_strb);
        dec_en   = value[0];
        if (variant_a) enc_en = value[1];
        sync_set = value[2];
      end
      ADDR_IRQ_STATUS: if (write_strb[0]) irq_clear = write_data[IRQ_BITS-1:0];
      ADDR_IRQ_ENABLE: begin
        value      = merge(32'(irq_enable), write_data, write_strb);
        irq_enable = value[IRQ_BITS-1:0];
      end
      ADDR_CFG_W: shadow.W = int'(merge(32'(shadow.W), write_data, write_strb) & 32'h1F);
      ADDR_CFG_I: shadow.I = int'(merge(32'(shadow.I), write_data, write_strb) & 32'hF);
      ADDR_CFG_P: shadow.P = int'(merge(32'(shadow.P), write_data, write_strb) & 32'hFF);
      ADDR_CFG_L: shadow.L = int'(merge(32'(shadow.L), write_data, write_strb) & 32'h3FF);
      ADDR_CFG_T: shadow.T = int'(merge(32'(shadow.T), write_data, write_strb) & 32'h7);
      ADDR_CFG_J: shadow.J = int'(merge(32'(shadow.J), write_data, write_strb) & 32'h7);
      ADDR_CFG_Z: shadow.Z = int'(merge(32'(shadow.Z), write_data, write_strb) & ((32'd1 << Z_W) - 1));
      ADDR_CFG_ES: shadow.ES = int'(merge(32'(shadow.ES), write_data, write_strb) & 32'h1);
      ADDR_CFG_PM: begin
        value = merge(masks_value(shadow), write_data, write_strb);
        for (int q = 0; q < PHASES; q++) shadow.PM[q] = int'(value[8 * q +: 8]);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  function int frame_of(int position);
    for (int f = 0; f < FRAMES; f++)
      if (frame_valid[f] && position >= frame_start[f] && position < frame_start[f] + frame_cfg[f].L)
        return f;
    return -1;
  endfunction

  function bit is_tail(int f, int position);
    return position - frame_start[f] >= frame_cfg[f].L - frame_cfg[f].tails();
  endfunction

  // First cycle after the last line beat of a position of frame f, 2Q + n_s
  function int beats_of(int f, int position);
    return frame_cfg[f].slot_beats(position - frame_start[f]);
  endfunction

  function void open_frame(int start);
    int f = frame_next;
    frame_next      = (frame_next + 1) % FRAMES;
    frame_valid[f]  = 1;
    frame_start[f]  = start;
    frame_number[f] = frames_accepted;
    frame_cfg[f]    = applied.copy();
    frames_accepted++;
    last_position   = start + applied.L - 1;
    if (applied.ES != 0 && applied.I == 1) es_event(ES_SINGLE_PASS, slot, 0, -1, frame_number[f]);
  endfunction

  // The set a start of frame would take: the newest accepted set whose
  // APPLY_DEC completed in this cycle or earlier. A claim stands in for
  // TUSER bit 1, whatever SYNC_SET now holds.
  function dmg_cfg candidate(bit new_set);
    if (sync_set && !new_set && !claim) return null;
    if (apply_dec_now && apply_dec_code == CODE_OK) return apply_dec_set;
    if (pending_valid) return pending;
    return null;
  endfunction

  function void take(dmg_cfg set, longint now);
    if (set == null) return;
    applied = set.copy();
    pending_taken = 1;
    claim = 0;
    if (apply_dec_now && apply_dec_code == CODE_OK) apply_dec_taken = 1;
    due_take[land(now, 2)]   = 1;
    due_active[land(now, 2)] = set.copy();
    due_irq[land(now, 2)][IRQ_DEC_TAKE] = 1;
  endfunction

  function void cadence(int f, longint now);
    due_irq[land(now, 2)][IRQ_CADENCE] = 1;
    due_increment[land(now, 3)][CNT_CADENCE] = 1;
    if (f >= 0) position_cadence[slot % NB_MOST] = 1;
  endfunction

  // A marked start of frame dropped with SYNC_SET = 1 claims the pending set
  // for the first start of frame that finds the decoder idle
  function void drop(longint now, bit marked);
    if (sync_set && marked) claim = 1;
    due_irq[land(now, 2)][IRQ_RECON_DROP] = 1;
    due_wait[land(now, 2)] = 1;
    due_increment[land(now, 3)][CNT_RECON_DROP] = 1;
    dropping = 1;
    es_drop  = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Line input
  // ---------------------------------------------------------------------------
  function void start_slot();
    int half = (slot % 2) * BITS;
    for (int b = 0; b < BITS; b++) line_llr[half + b] = 0;
    position_cadence[slot % NB_MOST] = 0;
  endfunction

  // Punctured beats are never stored, so they keep the 0 of start_slot
  function void store_beat(int f, bit [LANES*6-1:0] data);
    int at = (slot % 2) * BITS + frame_cfg[f].beat_at(slot - frame_start[f], phase) * LANES;
    for (int i = 0; i < LANES; i++) begin
      int value = int'($signed(data[6 * i +: 6]));
      if (value < -CHAN_MAX) value = -CHAN_MAX;
      line_llr[at + i] = byte'(value);
    end
  endfunction

  function void take_beat(int f, longint now, bit [LANES*6-1:0] data, bit last);
    bit due_last = slot - frame_start[f] == frame_cfg[f].L - 1 && phase == beats_of(f, slot) - 1;
    store_beat(f, data);
    if (last != due_last) cadence(f, now);
  endfunction

  // Questions on the specification, resolved here:
  //   With DEC_EN = 0, beats that belong to no accepted frame are ignored and
  //   not counted; beats of accepted frames are still checked.
  //   A W or P change drops a start of frame only when that start of frame
  //   would take the set (SYNC_SET = 0, or TUSER bit 1).
  //   Every reconfiguration drop is one of a W or P change waiting for idle,
  //   so a marked start of frame dropped while the decoder waits claims the
  //   set too, even when an APPLY_DEC in the wait kept W and P.
  function void line_step(longint now, bit valid, bit [LANES*6-1:0] data, bit [1:0] user, bit last);
    bit     sof = valid && user[0];
    int     f;
    bit     expected;
    dmg_cfg set;

    if (idle) begin
      if (!sof || !dec_en) return;
      take(candidate(user[1]), now);
      due_busy[land(now, 2)] = 1;
      invalidate_frames();
      engine.drop_pending();
      settle.clear_all();
      idle     = 0;
      dropping = 0;
      origin   = now;
      slot     = 0;
      phase    = 0;
      open_frame(0);
      start_slot();
      take_beat(frame_of(0), now, data, last);
      return;
    end

    f        = frame_of(slot);
    expected = f >= 0 && phase < beats_of(f, slot) && (!is_tail(f, slot) || phase >= 2 * frame_cfg[f].Q());

    if (sof) begin
      if (phase == 0 && slot > last_position) begin
        if (!dec_en) return;
        if (dropping) begin
          drop(now, user[1]);
          return;
        end
        set = candidate(user[1]);
        if (set != null && !set.same_grid(applied)) begin
          drop(now, user[1]);
          return;
        end
        take(set, now);
        open_frame(slot);
        take_beat(frame_of(slot), now, data, last);
        return;
      end
      if (dropping) drop(now, user[1]);
      else if (dec_en || f >= 0) cadence(f, now);
      return;
    end

    if (valid) begin
      if (expected) take_beat(f, now, data, last);
      else if (!dropping && (dec_en || f >= 0)) cadence(f, now);
    end else if (expected) cadence(f, now);
  endfunction

  // ---------------------------------------------------------------------------
  // Decoder datapath
  // ---------------------------------------------------------------------------
  function void datapath_step(longint now);
    int     period   = applied.P;
    int     spacing  = applied.spacing();
    int     source;
    int     offset;

    engine.land(now);
    es_take_flags();

    if (phase == C - 1 && slot >= 1) commit(slot - 1);
    if (phase == A) es_open(slot);

    // The last pass of the previous slot may spill into cycles 0 to A-1. Step
    // m issues window index R m + p on processor p, processor 0 first.
    source = phase >= A ? slot : slot - 1;
    offset = phase >= A ? phase - A : phase + period - A;
    if (source >= 0 && offset % spacing < applied.steps()) issue_step(now, source, offset);

    // A reconfiguration drop in the previous cycle clears every bit as it
    // stands after the flags known in this cycle, so the issue of the next
    // cycle sees it clear.
    settle.resolve(now, slot, applied.W);
    if (es_drop_due) begin
      settle.clear_bits();
      settle.note(ES_CLEAR_DROP, now, -1);
    end
    es_take_notes();

    if (phase == X) exit_capture(now, slot - 1 - applied.W);
  endfunction

  function void issue_step(longint now, int source, int offset);
    int spacing = applied.spacing();
    int pass    = offset / spacing;
    int ring    = source % ES_SLOTS;
    int earlier = pass < I_MAX ? es_issued[ring][pass] : 0;
    int skipped = 0;
    int issued  = 0;

    for (int p = 0; p < rows; p++) begin
      int index = rows * (offset % spacing) + p;
      int outcome;
      if (index >= applied.W) continue;
      outcome = issue_row(now, source, pass, index, p, offset);
      if (outcome == ISSUE_VALID) issued++;
      if (outcome == ISSUE_SKIPPED) skipped++;
    end
    if (skipped == 0) return;

    due_increment[land(now, 3)][CNT_SKIP] += longint'(skipped);
    if (issued > 0) es_event(ES_SPLIT_STEP, source, pass, -1, -1);
    if (earlier > 0 && !es_cut[ring][pass]) es_event(ES_MID_PASS_SKIP, source, pass, -1, -1);
    es_cut[ring][pass] = 1;
  endfunction
  // Bank bit b is bit b of the position, as on the line. Bits 2Z and above
  // stand for lanes Z to M-1 of both columns and are committed as 0.
  function void commit(int position);
    int f = frame_of(position);
    int half = (position % 2) * BITS;
    int bank = (position % NB_MOST) * BITS;
    int z;
    bit tail;
    if (f < 0) return;
    tail = is_tail(f, position);
    z    = frame_cfg[f].Z;
    for (int b = 0; b < BITS; b++) begin
      byte value = (tail && b < z) ? byte'(LLR_MAX) : (b < 2 * z) ? line_llr[half + b] : 8'sd0;
      engine.lam[bank + b] = value;
      channel[bank + b]    = value;
    end
  endfunction

  function int issue_row(longint now, int source, int pass, int index, int processor, int offset);
    int rb = source - applied.W + index;
    int ring = source % ES_SLOTS;
    int f;
    int t;
    int frame;
    int outcome;
    dmg_cfg set;

    if (rb < 0) return ISSUE_BUBBLE;
    f = frame_of(rb);
    if (f < 0) return ISSUE_BUBBLE;
    set = frame_cfg[f];
    if (pass >= set.I) return ISSUE_BUBBLE;
    t     = rb - frame_start[f];
    frame = frame_number[f];

    outcome = settle.decide(now, rb, set.ES != 0, processor);
    if (outcome == 2) es_take_refusal(source, pass, frame);
    if (outcome == 1) begin
      step_skipped[processor] = 1;
      total_skipped++;
      frame_skipped[frame] = skipped_of(frame) + 1;
      es_event_at(ES_SKIP, source, pass, processor, frame, rb);
      return ISSUE_SKIPPED;
    end

    engine.clear_edges();
    engine.z = set.Z;
    for (int j = 0; j < set.J; j++) begin
      int position = rb - j;
      if (t - j < 0) continue;
      for (int c = 0; c < COLS; c++) begin
        int e = 2 * (position % DL) + c;
        engine.present[e]  = 1;
        engine.writable[e] = !(c == 0 && t - j >= set.L - set.tails());
        engine.base[e]     = (position % NB_MOST) * BITS + c * set.Z;
        engine.shift[e]    = set.shift[(t - j) % set.T][j][c];
      end
    end
    engine.tag = settle.next_tag;
    engine.issue(now, rb % W_MOST, pass == 0 && index == applied.W - 1, processor, rb);
    settle.add_visit(now, rb, processor, !engine.read_satisfied);

    es_issued[ring][pass]++;
    if (engine.read_zero) es_event_at(ES_ZERO_READ, source, pass, processor, frame, rb);
    step_issued[processor] = 1;
    total_issued++;
    processor_issued[processor]++;
    frame_issued[frame] = issued_of(frame) + 1;
    return ISSUE_VALID;
  endfunction

  // ---------------------------------------------------------------------------
  // Early stopping
  // ---------------------------------------------------------------------------
  function void es_open(int source);
    int ring = source % ES_SLOTS;
    es_owner[ring] = source;
    for (int i = 0; i < I_MAX; i++) begin
      es_issued[ring][i] = 0;
      es_cut[ring][i]    = 0;
    end
  endfunction

  function void es_take_flags();
    while (engine.landed_tag.size() > 0)
      settle.landed(engine.landed_tag.pop_front(), engine.landed_flip.pop_front(), engine.landed_zero.pop_front());
  endfunction

  // Bit changes of this cycle, with the frame of their row block where it
  // still has one
  function void es_take_notes();
    while (settle.notes.size() > 0) begin
      dmg_es_event item = settle.notes.pop_front();
      int          f    = item.row >= 0 ? frame_of(item.row) : -1;
      item.cycle = longint'(cycle);
      item.slot  = slot;
      item.frame = f >= 0 ? frame_number[f] : -1;
      es_record(item);
    end
  endfunction

  // A refused skip is an event of its issue, like a skip
  function void es_take_refusal(int source, int pass, int frame);
    dmg_es_event item = settle.notes.pop_back();
    item.cycle = longint'(cycle);
    item.slot  = source;
    item.pass  = pass;
    item.frame = frame;
    es_record(item);
  endfunction

  function void es_event(dmg_es_kind_e kind, int source, int pass, int processor, int frame);
    es_event_at(kind, source, pass, processor, frame, -1);
  endfunction

  function void es_event_at(dmg_es_kind_e kind, int source, int pass, int processor, int frame, int row);
    es_record('{kind, longint'(cycle), source, pass, processor, frame, row, -1, -1, 0, 0});
  endfunction

  function void es_record(dmg_es_event item);
    es_events.push_back(item);
    es_event_count[int'(item.kind)]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Exit
  // ---------------------------------------------------------------------------
  function void exit_capture(longint now, int position);
    int     f;
    int     t;
    int     buffer;
    int     bank;
    int     ring;
    int     unsat;
    int     corrected;
    int     z;
    bit     tail;
    dmg_cfg set;

    if (position < 0) return;
    f = frame_of(position);
    if (f < 0) return;
    set    = frame_cfg[f];
    z      = set.Z;
    t      = position - frame_start[f];
    tail   = t >= set.L - set.tails();
    buffer = position % 2;
    bank   = (position % NB_MOST) * BITS;
    ring   = (position % DL) * BITS;

    // Hard decisions and corrected bits over the 2Z bits of the position,
    // pinned and punctured bits left out of the count
    corrected = 0;
    for (int b = 0; b < BITS; b++) begin
      byte value = b < 2 * z ? engine.lam[bank + b] : 8'sd0;
      exit_post[buffer * BITS + b] = value;
      hard[ring + b] = byte'(value < 0);
      if (b >= 2 * z || (tail && b < z)) continue;
      if (b >= z && !set.parity_sent(t, (b - z) / LANES)) continue;
      if ((value < 0) != (channel[bank + b] < 0)) corrected++;
    end

    // Syndrome of row block t from the emitted decisions of t-J+1 to t
    unsat = 0;
    for (int r = 0; r < z; r++) begin
      int sum = 0;
      for (int j = 0; j < set.J; j++) begin
        if (t - j < 0) continue;
        for (int c = 0; c < COLS; c++)
          sum ^= int'(hard[((position - j) % DL) * BITS + c * z + (r + set.shift[(t - j) % set.T][j][c]) % z]);
      end
      unsat += sum;
    end

    exit_valid[buffer]     = 1;
    exit_position[buffer]  = position;
    exit_frame[buffer]     = frame_number[f];
    exit_t[buffer]         = t;
    exit_tail[buffer]      = tail;
    exit_last[buffer]      = t == set.L - 1;
    exit_cadence[buffer]   = position_cadence[position % NB_MOST];
    exit_unsat[buffer]     = unsat;
    exit_corrected[buffer] = corrected;
    exit_quarters[buffer]  = set.Q();
    exit_set[buffer]       = set;
    exit_reference[buffer] = origin + wide(position * applied.P + (tail ? 2 * set.Q() : 0));
  endfunction

  // ---------------------------------------------------------------------------
  // End of cycle
  // ---------------------------------------------------------------------------
  // A position counts from the cycle of its first output beat
  function void emit(longint first_beat, int buffer);
    int counts = land(first_beat, 2);
    due_increment[counts][CNT_POSITIONS] += 1;
    due_increment[counts][CNT_CORRECTED] += longint'(exit_corrected[buffer]);
    due_increment[counts][CNT_UNSAT]     += longint'(exit_unsat[buffer]);
    if (exit_unsat[buffer] != 0) begin
      due_increment[counts][CNT_UNSAT_POS] += 1;
      due_irq[land(first_beat, 1)][IRQ_UNSAT] = 1;
    end
  endfunction

  // Lands every change due in cycle now + 1
  function void end_of_cycle(longint now);
    int r = land(now, 1);
    register_write();

    // APPLY results; a set taken in this cycle is the newest accepted one
    if (apply_dec_now) begin
      dec_code = 4'(apply_dec_code);
      if (apply_dec_code != CODE_OK) due_irq[r][IRQ_REFUSED] = 1;
    end
    if (pending_taken) pending_valid = 0;
    if (apply_dec_now && apply_dec_code == CODE_OK && !apply_dec_taken) begin
      pending       = apply_dec_set;
      pending_valid = 1;
    end
    if (apply_enc_now) begin
      enc_code = 4'(apply_enc_code);
      if (apply_enc_code != CODE_OK) due_irq[r][IRQ_REFUSED] = 1;
      else begin
        enc_pending       = shadow.copy();
        enc_pending_valid = 1;
      end
    end

    // Counters: an increment landing with a clearing write survives it
    foreach (counters[k]) begin
      longint value = longint'(32'(counters[k]) & ~clear_mask[k]);
      value = value + due_increment[r][k];
      if (value > 64'hFFFF_FFFF) value = 64'hFFFF_FFFF;
      counters[k] = value;
    end

    // A setting event landing with a W1C write of its bit leaves it set
    irq_status = (irq_status & ~irq_clear) | due_irq[r];

    // Decoder state; an accepted APPLY landing with a take stays pending
    if (due_take[r]) begin
      shown_pending = 0;
      shown_active  = due_active[r];
    end
    if (apply_dec_now && apply_dec_code == CODE_OK) shown_pending = 1;
    if (due_wait[r]) shown_wait = 1;
    if (due_idle[r]) begin
      shown_idle = 1;
      shown_wait = 0;
    end
    if (due_busy[r]) shown_idle = 0;
    forget(r);
  endfunction

  // The decoder turns idle at cycle 0 of slot g_last + W + 3, the next cycle
  function void advance();
    if (idle) return;
    phase++;
    if (phase == applied.P) begin
      phase = 0;
      slot++;
      if (slot == last_position + applied.W + 3) begin
        due_idle[land(longint'(cycle) + 1, 1)] = 1;
        idle     = 1;
        dropping = 0;
        invalidate_frames();
        return;
      end
      start_slot();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs of the next cycle
  // ---------------------------------------------------------------------------
  function void predict(longint next);
    int position;
    int buffer;
    int beat;
    int first;
    int quarters;

    clear_outputs();
    exp_irq = |(irq_status & irq_enable);
    if (idle) return;

    position = slot - applied.W - 2;
    if (position < 0) return;
    buffer = position % 2;
    if (!exit_valid[buffer] || exit_position[buffer] != position) return;

    quarters = exit_quarters[buffer];
    first    = exit_tail[buffer] ? 2 * quarters : 0;
    if (variant_a) begin
      if (phase < first || phase >= first + quarters) return;
      beat           = phase - first;
      exp_hard_valid = 1;
      exp_hard_user  = user_bits(buffer, beat == 0);
      exp_hard_last  = exit_last[buffer] && beat == quarters - 1;
      if (!exit_tail[buffer])
        for (int i = 0; i < INFO_LANES; i++)
          exp_hard_data[i] = exit_post[buffer * BITS + beat * INFO_LANES + i] < 0;
    end else begin
      // Sent beats only, at the line cadence
      if (phase < first || phase >= exit_set[buffer].slot_beats(exit_t[buffer])) return;
      beat           = exit_set[buffer].beat_at(exit_t[buffer], phase);
      exp_soft_valid = 1;
      exp_soft_user  = user_bits(buffer, phase == 0);
      exp_soft_last  = exit_last[buffer] && phase == exit_set[buffer].slot_beats(exit_t[buffer]) - 1;
      for (int i = 0; i < LANES; i++)
        exp_soft_data[8 * i +: 8] = exit_post[buffer * BITS + beat * LANES + i];
    end

    if (phase == first) begin
      dmg_position_record record = new();
      record.frame           = exit_frame[buffer];
      record.position        = exit_t[buffer];
      record.reference_cycle = exit_reference[buffer];
      record.output_cycle    = next;
      record.user            = user_bits(buffer, exit_t[buffer] == 0);
      record.unsatisfied     = exit_unsat[buffer];
      record.corrected       = exit_corrected[buffer];
      records.push_back(record);
      positions_out++;
      emit(next, buffer);
    end
  endfunction

  function bit [3:0] user_bits(int buffer, bit first_beat);
    return {exit_cadence[buffer], exit_unsat[buffer] != 0, exit_tail[buffer],
            first_beat && exit_t[buffer] == 0};
  endfunction
endclass
