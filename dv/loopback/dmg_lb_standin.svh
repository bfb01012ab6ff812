// =============================================================================
// dmg_lb_standin.svh : behavioural encoder of the stand-in transmitter
// =============================================================================

typedef class dmg_lb_standin;

// One frame inside the stand-in, from its first information beat to its
// last coded slot
class dmg_lb_standin_frame;
  dmg_cfg  set;
  bit      new_set;
  column_t info[];
  int      beat_state[];
  int      start_slot;

  function new(dmg_cfg set, bit new_set);
    this.set     = set;
    this.new_set = new_set;
    info         = new[set.L - TAILS];
    beat_state   = new[(set.L - TAILS) * INFO_BEATS];
    foreach (info[p]) info[p] = '0;
    foreach (beat_state[b]) beat_state[b] = dmg_lb_standin::BEAT_ABSENT;
  endfunction

  function bit position_present(int p);
    for (int b = 0; b < INFO_BEATS; b++)
      if (beat_state[p * INFO_BEATS + b] inside {dmg_lb_standin::BEAT_ABSENT, dmg_lb_standin::BEAT_LATE})
        return 0;
    return 1;
  endfunction
endclass

// The encoder rules of the Codec Specification, section 11, on whole beats.
// Parity comes from the model's offline encoder run over the frame so far,
// which is exact because the code is causal.
class dmg_lb_standin;
  localparam int BEAT_ABSENT = 0;
  localparam int BEAT_STORED = 1;
  localparam int BEAT_ZERO   = 2;
  localparam int BEAT_LATE   = 3;
  localparam int BEAT_TAKEN  = 4;

  localparam int BUFFER_BEATS = 8;
  localparam int RESET_L      = 64;
  localparam int RESET_P      = 16;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  bit                  enc_en;
  bit                  dec_en;
  bit                  sync_set;
  dmg_cfg              shadow;
  dmg_cfg              active;
  dmg_cfg              pending;
  bit                  pending_valid;
  bit [3:0]            enc_code;
  bit [IRQ_BITS-1:0]   irq_status;
  bit [IRQ_BITS-1:0]   irq_enable;
  longint              count_late;
  longint              count_last;

  // ---------------------------------------------------------------------------
  // Grid, input and frames
  // ---------------------------------------------------------------------------
  int                  period;
  int                  next_period;
  int                  phase;
  int                  slot;
  int                  buffered;
  bit                  dropping;
  bit                  input_open;
  int                  input_position;
  int                  input_beat;
  dmg_lb_standin_frame input_frame;
  dmg_lb_standin_frame waiting;
  dmg_lb_standin_frame running;
  int                  previous_last;
  dmg_cfg              previous_set;

  // Content of the running slot and of the next one
  bit                  slot_valid[2];
  position_t           slot_word[2];
  bit                  slot_tail[2];
  bit                  slot_sof[2];
  bit                  slot_new[2];
  bit                  slot_last[2];

  // Outputs of the next cycle
  bit                  ready;
  bit                  coded_valid;
  bit [LANES-1:0]      coded_data;
  bit [1:0]            coded_user;
  bit                  coded_last;

  function new();
    shadow       = new();
    active       = new();
    pending      = new();
    previous_set = new();
    reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void reset();
    enc_en         = 1;
    dec_en         = 1;
    sync_set       = 0;
    shadow.set_reset();
    active.set_reset();
    previous_set.set_reset();
    pending_valid  = 0;
    enc_code       = 4'(CODE_NONE);
    irq_status     = '0;
    irq_enable     = '0;
    count_late     = 0;
    count_last     = 0;
    period         = RESET_P;
    next_period    = RESET_P;
    phase          = 0;
    slot           = 0;
    buffered       = 0;
    dropping       = 0;
    input_open     = 0;
    input_frame    = null;
    waiting        = null;
    running        = null;
    previous_last  = -1;
    foreach (slot_valid[k]) slot_valid[k] = 0;
    ready          = 1;
    coded_valid    = 0;
    coded_data     = '0;
    coded_user     = '0;
    coded_last     = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  function void step(bit info_valid, bit [M/4-1:0] info_data, bit info_last,
                     bit access, bit pwrite, bit [11:0] paddr, bit [31:0] pwdata, bit [3:0] pstrb);
    if (info_valid && ready) accept(info_data, info_last);
    if (access && pwrite) write(int'({paddr[11:2], 2'b00}), pwdata, pstrb);
    if (phase == period - 2) cutoff(slot + 1);

    phase++;
    if (phase == period) begin
      phase         = 0;
      slot++;
      period        = next_period;
      slot_valid[0] = slot_valid[1];
      slot_word[0]  = slot_word[1];
      slot_tail[0]  = slot_tail[1];
      slot_sof[0]   = slot_sof[1];
      slot_new[0]   = slot_new[1];
      slot_last[0]  = slot_last[1];
      slot_valid[1] = 0;
    end

    drive();
  endfunction

  function void drive();
    bit held = !input_open && (!enc_en || waiting != null);
    ready       = dropping || (buffered < BUFFER_BEATS && !held);
    coded_valid = slot_valid[0] && phase < BEATS && (!slot_tail[0] || phase >= BEATS / 2);
    coded_data  = '0;
    coded_user  = '0;
    coded_last  = 0;
    if (!coded_valid) return;
    coded_data = slot_word[0][phase * LANES +: LANES];
    coded_user = {slot_new[0] && phase == 0, slot_sof[0] && phase == 0};
    coded_last = slot_last[0] && phase == BEATS - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Information input
  // ---------------------------------------------------------------------------
  function void accept(bit [M/4-1:0] data, bit last);
    dmg_lb_standin_frame frame;
    int                  index;
    int                  L;

    if (dropping) begin
      if (last) dropping = 0;
      return;
    end

    // Set take on the first beat of a frame
    if (!input_open) begin
      bit took = pending_valid;
      if (took) begin
        active        = pending.copy();
        pending_valid = 0;
      end
      frame          = new(active.copy(), took);
      input_frame    = frame;
      input_open     = 1;
      input_position = 0;
      input_beat     = 0;
      waiting        = frame;
    end

    frame = input_frame;
    L     = frame.set.L;
    index = input_position * INFO_BEATS + input_beat;
    if (frame.beat_state[index] != BEAT_LATE) begin
      frame.beat_state[index] = BEAT_STORED;
      frame.info[input_position][input_beat * INFO_LANES +: INFO_LANES] = data;
      buffered++;
    end

    // TLAST
    if (input_position == L - 4 && input_beat == INFO_BEATS - 1) begin
      if (!last) begin
        count_last++;
        irq_status[IRQ_ENC_ERR] = 1;
        dropping = 1;
      end
      input_open = 0;
    end else if (last) begin
      count_last++;
      irq_status[IRQ_ENC_ERR] = 1;
      for (int k = index + 1; k < frame.beat_state.size(); k++) frame.beat_state[k] = BEAT_ZERO;
      input_open = 0;
    end else if (input_beat == INFO_BEATS - 1) begin
      input_beat = 0;
      input_position++;
    end else begin
      input_beat++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cutoff of slot x, in cycle P_E - 2 of slot x - 1
  // ---------------------------------------------------------------------------
  function void cutoff(int x);
    if (running != null && x <= running.start_slot + running.set.L - 1) begin
      take(running, x - running.start_slot);
      return;
    end
    if (running != null) begin
      previous_last = running.start_slot + running.set.L - 1;
      previous_set  = running.set;
      running       = null;
    end
    if (waiting == null || !waiting.position_present(0)) return;
    if (x < RESET_L + W_MAX + 3) return;
    if (!waiting.set.same_grid(previous_set) && x < previous_last + W_MAX + 4) return;

    running            = waiting;
    waiting            = null;
    running.start_slot = x;
    next_period        = running.set.P;
    take(running, 0);
  endfunction

  function void take(dmg_lb_standin_frame frame, int p);
    int        L = frame.set.L;
    dmg_cfg    part;
    column_t   known[];
    position_t word[];

    if (p <= L - 4) begin
      for (int b = 0; b < INFO_BEATS; b++) begin
        int index = p * INFO_BEATS + b;
        case (frame.beat_state[index])
          BEAT_STORED: begin
            frame.beat_state[index] = BEAT_TAKEN;
            buffered--;
          end
          BEAT_ABSENT: begin
            frame.beat_state[index] = BEAT_LATE;
            frame.info[p][b * INFO_LANES +: INFO_LANES] = '0;
            count_late++;
            irq_status[IRQ_ENC_ERR] = 1;
          end
          default: ;
        endcase
      end
    end

    // Frame cut after position p, so that positions 0 to p keep their information
    part   = frame.set.copy();
    part.L = (p + 4 < L) ? p + 4 : L;
    known  = new[part.L - TAILS];
    foreach (known[t]) known[t] = frame.info[t];
    dmg_code::encode(part, known, word);

    slot_valid[1] = 1;
    slot_word[1]  = word[p];
    slot_tail[1]  = p >= L - TAILS;
    slot_sof[1]   = p == 0;
    slot_new[1]   = p == 0 && frame.new_set;
    slot_last[1]  = p == L - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Register file, encoder side only
  // ---------------------------------------------------------------------------
  function void write(int word, bit [31:0] data, bit [3:0] strb);
    if (word >= ADDR_TABLE && word < ADDR_TABLE + 4 * 32) begin
      if (strb[0]) shadow.set_entry((word - ADDR_TABLE) / 4, int'(data[SHIFT_W-1:0]));
      return;
    end
    case (word)
      ADDR_CTRL: if (strb[0]) begin
        dec_en   = data[0];
        enc_en   = data[1];
        sync_set = data[2];
      end
      ADDR_COMMAND: if (strb[0] && data[1]) begin
        enc_code = 4'(shadow.code());
        if (enc_code == CODE_OK) begin
          pending       = shadow.copy();
          pending_valid = 1;
        end else begin
          irq_status[IRQ_REFUSED] = 1;
        end
      end
      ADDR_IRQ_STATUS: if (strb[0]) irq_status &= ~data[IRQ_BITS-1:0];
      ADDR_IRQ_ENABLE: if (strb[0]) irq_enable = data[IRQ_BITS-1:0];
      ADDR_CFG_W: if (strb[0]) shadow.W = int'(data[3:0]);
      ADDR_CFG_I: if (strb[0]) shadow.I = int'(data[3:0]);
      ADDR_CFG_P: if (strb[0]) shadow.P = int'(data[7:0]);
      ADDR_CFG_L: if (strb[1:0] == 2'b11) shadow.L = int'(data[9:0]);
      ADDR_CFG_T: if (strb[0]) shadow.T = int'(data[2:0]);
      ADDR_COUNTERS + 4 * CNT_ENC_LATE: count_late = 0;
      ADDR_COUNTERS + 4 * CNT_ENC_LAST: count_last = 0;
      default: ;
    endcase
  endfunction

  function bit [31:0] read(int word, output bit error);
    error = 0;
    if (word >= ADDR_TABLE && word < ADDR_TABLE + 4 * 32) return 32'(shadow.entry((word - ADDR_TABLE) / 4));
    if (word >= ADDR_COUNTERS && word < ADDR_COUNTERS + 4 * CNT_ENC_LATE) return '0;
    case (word)
      ADDR_ID:                          return ID_VALUE;
      ADDR_COMMAND:                     return '0;
      ADDR_PARAM:                       return 32'(M) | (32'(D) << 16) | (32'(W_MAX) << 20) | (32'd1 << 24);
      ADDR_CTRL:                        return {29'd0, sync_set, enc_en, dec_en};
      ADDR_STATUS:                      return 32'(CODE_NONE) | (32'(enc_code) << 4) |
                                               (32'(pending_valid) << 9) | (32'd1 << 10);
      ADDR_IRQ_STATUS:                  return 32'(irq_status);
      ADDR_IRQ_ENABLE:                  return 32'(irq_enable);
      ADDR_CFG_W:                       return 32'(shadow.W);
      ADDR_CFG_I:                       return 32'(shadow.I);
      ADDR_CFG_P:                       return 32'(shadow.P);
      ADDR_CFG_L:                       return 32'(shadow.L);
      ADDR_CFG_T:                       return 32'(shadow.T);
      ADDR_ENC_ACTIVE:                  return 32'(active.W) | (32'(active.I) << 4) |
                                               (32'(active.T) << 8) | (32'(active.P) << 16);
      ADDR_ENC_ACTIVE_L:                return 32'(active.L);
      ADDR_COUNTERS + 4 * CNT_ENC_LATE: return 32'(count_late);
      ADDR_COUNTERS + 4 * CNT_ENC_LAST: return 32'(count_last);
      default: begin
        error = 1;
        return '0;
      end
    endcase
  endfunction

  function bit irq();
    return |(irq_status & irq_enable);
  endfunction
endclass
