// =============================================================================
// dmg_tb_agents.svh : line input and APB drivers
// =============================================================================

typedef class dmg_tb_latency;
typedef class dmg_tb_coverage;
typedef class dmg_tb_es_check;

// -----------------------------------------------------------------------------
// Line driver
// -----------------------------------------------------------------------------
// One planned line beat. An extra beat is off the frame's cadence.
typedef struct {
  bit extra;
  bit junk;
  bit sof;
  bit new_set;
  bit last;
  int t;
  int k;
} dmg_tb_beat_t;

class dmg_tb_line_driver;
  virtual dmg_line_if #(LANES) vif;
  dmg_tb_latency    latency;
  dmg_tb_coverage   coverage;
  dmg_tb_es_check   es;

  dmg_tb_frame      queue[$];
  dmg_tb_frame      current;
  dmg_tb_beat_t     plan[longint];
  dmg_tb_record     due_at[longint];
  longint           plan_end;
  bit               current_dead;
  bit               junk_idle = 1;
  int               frames;

  // Sender grid: next slot after the last frame sent and its period
  bit               sent_any;
  longint           send_next;
  int               send_p;

  // Predicted decoder state
  bit               busy;
  longint           base;
  int               grid_w;
  int               grid_p;
  longint           last_slot;
  bit               recon_wait;
  bit               fresh_grid;
  bit               dec_enabled = 1;
  dmg_tb_record     slot_record[longint];

  // Last accepted frame, for J changes across a frame boundary
  bit               accepted_any;
  int               accepted_j;
  int               accepted_z;
  bit [31:0]        accepted_pm;
  longint           accepted_end;

  // Counter values expected since the last clear
  longint           cadence_expected;
  longint           recon_expected;
  longint           accepted_frames;

  function new(virtual dmg_line_if #(LANES) vif);
    this.vif = vif;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  function void send(dmg_tb_frame frame);
    frame.id = frames++;
    queue.push_back(frame);
  endfunction

  function bit empty();
    return current == null && queue.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Decoder state predicted from the line
  // ---------------------------------------------------------------------------
  function longint idle_cycle();
    return base + (last_slot + grid_w + 3) * longint'(grid_p);
  endfunction

  function bit idle_at(longint cycle);
    return !busy || cycle >= idle_cycle();
  endfunction

  function bit on_grid(longint cycle);
    longint offset = cycle - base;
    return offset >= 0 && offset % grid_p == 0 && offset / grid_p >= last_slot + 1;
  endfunction

  // Cadence errors of a beat that is not on a frame's cadence: it flags the
  // position of its slot when the slot holds one
  function int classify_extra(longint cycle);
    longint offset;
    longint slot;
    int     place;
    if (!dec_enabled || recon_wait || idle_at(cycle)) return 0;
    offset = cycle - base;
    if (offset < 0) return 0;
    slot  = offset / grid_p;
    place = int'(offset % grid_p);
    if (slot_record.exists(slot)) begin
      dmg_tb_record position = slot_record[slot];
      if (place < position.slot_end() && !(position.tail && place < tail_beat(position.Q))) begin
        dmg_tb_log::fail($sformatf("test plan puts an extra beat on the cadence, cycle %0d", cycle));
        return 0;
      end
      position.flag = 1;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduling
  // ---------------------------------------------------------------------------
  function void schedule(dmg_tb_frame frame, longint cycle);
    longint start;
    int     lead = 0;
    int     L    = frame.L();
    int     P    = frame.P();
    longint first_slot;

    foreach (frame.errors[k])
      if (frame.errors[k].kind == ERR_STRAY_BEFORE && frame.errors[k].beat > lead)
        lead = frame.errors[k].beat;

    // Start of frame
    if (frame.start_at >= 0) start = frame.start_at;
    else if (frame.after_idle) start = max_long(cycle + lead, idle_at(cycle) ? cycle : idle_cycle()) + frame.shift;
    else if (sent_any) start = send_next + longint'(frame.gap_slots) * send_p + frame.shift;
    else start = cycle + lead + frame.shift;
    if (start - lead < cycle) begin
      if (frame.start_at >= 0) dmg_tb_log::fail($sformatf("frame %0d start cycle %0d has passed", frame.id, frame.start_at));
      if (!frame.after_idle && sent_any && frame.start_at < 0)
        start += ((cycle - (start - lead) + send_p - 1) / send_p) * send_p;
      else
        start = cycle + lead;
    end
    frame.sof_cycle = start;

    build_plan(frame, start);

    // Stray beats ahead of the start meet the decoder as it was
    foreach (plan[c]) if (c < start) frame.cadence += classify_extra(c);

    decide(frame, start);

    if (frame.fate == FATE_ACCEPTED) begin
      if (coverage != null) begin
        coverage.cg_j.sample(frame.set.J, frame.set.T);
        coverage.cg_z.sample(frame.set.quarters(), frame.set.P);
        coverage.cg_wide.sample(frame.set.W);
        if (accepted_any) begin
          coverage.sample_change(0, accepted_j, frame.set.J, start == accepted_end);
          coverage.sample_z_change(0, accepted_z, frame.set.Z, start == accepted_end);
        end
        coverage.cg_punct_frame.sample(frame.set.P < line_beats(frame.set.quarters()),
                                       !accepted_any || accepted_pm == frame.set.masks_word() ?
                                       dmg_tb_coverage::MASKS_SAME :
                                       (start == accepted_end ? dmg_tb_coverage::MASKS_BOUNDARY :
                                                                dmg_tb_coverage::MASKS_GAP));
      end
      accepted_any  = 1;
      accepted_j    = frame.set.J;
      accepted_z    = frame.set.Z;
      accepted_pm   = frame.set.masks_word();
      accepted_end  = start + longint'(L) * P;
      first_slot    = (start - base) / grid_p;
      frame.accepted_number = int'(accepted_frames) - 1;
      if (es != null) es.plan.accepted(frame, base, int'(first_slot), fresh_grid);
      frame.records = new[L];
      for (int t = 0; t < L; t++) begin
        dmg_tb_record position = new();
        position.frame     = frame.id;
        position.t         = t;
        position.L         = L;
        position.W         = frame.set.W;
        position.I         = frame.set.I;
        position.P         = P;
        position.J         = frame.set.J;
        position.Q         = frame.set.quarters();
        position.sent      = frame.set.n_sent(t);
        position.tail      = frame.set.is_tail(t);
        position.reference = start + longint'(t) * P + (position.tail ? tail_beat(position.Q) : 0);
        frame.records[t]   = position;
        if (coverage != null && position.sent < 2 * position.Q) coverage.cg_punct.sample(t % PHASES, position.tail);
        slot_record[first_slot + t] = position;
        due_at[position.reference]  = position;
      end
      count_accepted(frame, start);
    end else if (frame.fate == FATE_DROPPED_CADENCE) begin
      foreach (plan[c]) if (c >= start) frame.cadence += classify_extra(c);
    end

    cadence_expected += frame.cadence;
    frame.scheduled   = 1;
    current           = frame;
    current_dead      = 0;
    sent_any          = 1;
    send_next         = start + longint'(L) * P;
    send_p            = P;
    if (coverage != null) coverage.sample_frame(frame);
    dmg_tb_log::note($sformatf("line: %s starts at cycle %0d, %s, %0d cadence errors due",
                               frame.describe(), start, frame.fate.name(), frame.cadence));
  endfunction

  // Cycle k of a slot carries the beat that the set's masks place there: the
  // information beats at 0 to 2Q - 1, then the sent parity beats back to back
  function void build_plan(dmg_tb_frame frame, longint start);
    int     L     = frame.L();
    int     P     = frame.P();
    int     q     = frame.set.quarters();
    int     ends  = frame.set.slot_beats(L - 1);
    longint final_cycle = start + longint'(L - 1) * P + ends - 1;
    plan.delete();
    due_at.delete();
    plan_end = final_cycle;

    // Cadence
    for (int t = 0; t < L; t++) begin
      int beats = frame.set.slot_beats(t);
      for (int k = frame.set.first_cycle(t); k < beats; k++) begin
        dmg_tb_beat_t beat;
        beat.extra   = 0;
        beat.junk    = 0;
        beat.sof     = t == 0 && k == 0;
        beat.new_set = beat.sof && frame.new_set;
        beat.last    = t == L - 1 && k == beats - 1;
        beat.t       = t;
        beat.k       = frame.set.beat_at(t, k);
        plan[start + longint'(t) * P + k] = beat;
      end
    end

    // Errors
    foreach (frame.errors[n]) begin
      dmg_tb_error  error = frame.errors[n];
      longint       cycle = start + longint'(error.position) * P + error.beat;
      dmg_tb_beat_t beat;
      beat.extra   = 1;
      beat.junk    = 1;
      beat.sof     = 0;
      beat.new_set = 0;
      beat.last    = $urandom_range(1);
      beat.t       = error.position;
      beat.k       = 0;
      case (error.kind)
        ERR_MISSING_BEAT:   plan.delete(cycle);
        ERR_MISSING_SOF:    plan.delete(start);
        ERR_EXTRA_BEAT:     plan[cycle] = beat;
        ERR_TAIL_EARLY:     plan[cycle] = beat;
        ERR_SOF_INSIDE:     if (plan.exists(cycle)) plan[cycle].sof = 1;
        ERR_TLAST_EARLY:    if (plan.exists(cycle)) plan[cycle].last = 1;
        ERR_TLAST_MISSING:  plan[final_cycle].last = 0;
        ERR_LATE_LAST_BEAT: begin
          longint from = final_cycle;
          longint to   = start + longint'(L - 1) * P + error.beat;
          beat       = plan[from];
          beat.extra = 1;
          plan.delete(from);
          plan[to]   = beat;
        end
        ERR_STRAY_BEFORE:   plan[start - error.beat] = beat;
        default: ;
      endcase
      if (coverage != null) coverage.sample_error(error.kind);
    end
    foreach (plan[c]) if (c > plan_end) plan_end = c;
  endfunction

  function void decide(dmg_tb_frame frame, longint start);
    bit idle = idle_at(start);
    if (frame.has_error(ERR_MISSING_SOF)) frame.fate = idle ? FATE_IGNORED : FATE_DROPPED_CADENCE;
    else if (!dec_enabled) frame.fate = FATE_IGNORED;
    else if (idle) frame.fate = FATE_ACCEPTED;
    else if (recon_wait) frame.fate = FATE_DROPPED_RECON;
    else if (!on_grid(start)) frame.fate = FATE_DROPPED_CADENCE;
    else if (frame.set.W != grid_w || frame.set.P != grid_p) begin
      frame.fate = FATE_DROPPED_RECON;
      recon_wait = 1;
    end else frame.fate = FATE_ACCEPTED;

    if (frame.fate == FATE_DROPPED_RECON) begin
      recon_expected++;
      if (es != null) es.plan.dropped(start);
    end
    if (frame.fate != FATE_ACCEPTED) return;

    accepted_frames++;
    fresh_grid = idle;
    if (idle) begin
      busy       = 1;
      base       = start;
      grid_w     = frame.set.W;
      grid_p     = frame.set.P;
      last_slot  = frame.L() - 1;
      recon_wait = 0;
      slot_record.delete();
    end else begin
      last_slot = (start - base) / grid_p + frame.L() - 1;
    end
  endfunction

  // Errors on the cadence of an accepted frame, one per cycle at most
  function void count_accepted(dmg_tb_frame frame, longint start);
    int L = frame.L();
    int P = frame.P();
    for (int t = 0; t < L; t++) begin
      int beats = frame.set.slot_beats(t);
      for (int k = frame.set.first_cycle(t); k < beats; k++) begin
        longint cycle = start + longint'(t) * P + k;
        bit     wrong;
        if (!plan.exists(cycle) || plan[cycle].extra) wrong = 1;
        else wrong = plan[cycle].sof != (t == 0 && k == 0) ||
                     plan[cycle].last != (t == L - 1 && k == beats - 1);
        if (wrong) begin
          frame.cadence++;
          frame.records[t].flag = 1;
        end
      end
    end
    foreach (plan[c]) if (c >= start && plan[c].extra) frame.cadence += classify_extra(c);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Positions in flight are lost. Without keep_line the frame on the line and
  // the queue are abandoned, otherwise the line carries on into the reset.
  function void on_reset(bit keep_line);
    busy             = 0;
    accepted_any     = 0;
    recon_wait       = 0;
    cadence_expected = 0;
    recon_expected   = 0;
    slot_record.delete();
    current_dead     = 1;
    if (!keep_line) begin
      if (current != null) current.done = 1;
      foreach (queue[k]) queue[k].done = 1;
      queue.delete();
      current = null;
      plan.delete();
      due_at.delete();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(vif.drv_cb);
      step(now());
    end
  endtask

  function void step(longint cycle);
    if (current != null && cycle > plan_end) begin
      current.done = 1;
      current      = null;
      plan.delete();
      due_at.delete();
    end
    if (current == null && queue.size() > 0) schedule(queue.pop_front(), cycle);

    if (current != null && plan.exists(cycle)) drive_beat(plan[cycle]);
    else drive_idle();

    if (current != null && !current_dead && due_at.exists(cycle)) latency.push(due_at[cycle]);
  endfunction

  function bit [LINE_WIDTH-1:0] junk();
    bit [LINE_WIDTH+31:0] data = '0;
    for (int k = 0; k < LINE_WIDTH; k += 32) data = {data[LINE_WIDTH-1:0], $urandom()};
    return data[LINE_WIDTH-1:0];
  endfunction

  function void drive_beat(dmg_tb_beat_t beat);
    bit [LINE_WIDTH-1:0] data;
    if (beat.junk) begin
      data = junk();
    end else begin
      int first = beat.t * BITS;
      int q     = current.set.quarters();
      if (beat.k < 0) dmg_tb_log::fail($sformatf("test plan: no beat at cycle %0d of position %0d", now(), beat.t));
      for (int i = 0; i < LANES; i++) data[6 * i +: 6] = 6'(current.llr[first + beat_bit(beat.k, q, i)]);
    end
    vif.drv_cb.tvalid <= 1'b1;
    vif.drv_cb.tdata  <= data;
    vif.drv_cb.tuser  <= {beat.new_set, beat.sof};
    vif.drv_cb.tlast  <= beat.last;
  endfunction

  function void drive_idle();
    vif.drv_cb.tvalid <= 1'b0;
    if (junk_idle) begin
      vif.drv_cb.tdata <= junk();
      vif.drv_cb.tuser <= 2'($urandom_range(3));
      vif.drv_cb.tlast <= 1'($urandom_range(1));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// APB driver
// -----------------------------------------------------------------------------
class dmg_tb_apb_driver;
  virtual dmg_apb_if vif;
  int                max_idle = 2;
  longint            last_access;

  function new(virtual dmg_apb_if vif);
    this.vif = vif;
  endfunction

  // Setup and access phases. With access_at the access phase falls in that
  // cycle, otherwise after 0 to max_idle idle cycles.
  task transfer(dmg_apb_request_t request, output dmg_apb_response_t response,
                input longint access_at = -1);
    if (!at_edge()) @(vif.drv_cb);
    if (access_at >= 0) begin
      if (now() > access_at - 1)
        dmg_tb_log::fail($sformatf("APB access planned for cycle %0d is too late", access_at));
      while (now() < access_at - 1) @(vif.drv_cb);
    end else begin
      repeat (pick(0, max_idle)) @(vif.drv_cb);
    end

    // Setup
    vif.drv_cb.psel    <= 1'b1;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite  <= request.write;
    vif.drv_cb.paddr   <= request.addr;
    vif.drv_cb.pwdata  <= request.write ? request.data : $urandom();
    vif.drv_cb.pstrb   <= request.write ? request.strb : 4'h0;
    vif.drv_cb.pprot   <= 3'($urandom_range(7));
    @(vif.drv_cb);

    // Access
    vif.drv_cb.penable <= 1'b1;
    last_access = now();
    @(vif.drv_cb);
    response.data  = vif.drv_cb.prdata;
    response.error = vif.drv_cb.pslverr;
    idle();
  endtask

  function void idle();
    vif.drv_cb.psel    <= 1'b0;
    vif.drv_cb.penable <= 1'b0;
    vif.drv_cb.pwrite  <= 1'($urandom_range(1));
    vif.drv_cb.paddr   <= 12'($urandom());
    vif.drv_cb.pwdata  <= $urandom();
    vif.drv_cb.pstrb   <= 4'($urandom_range(15));
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, output bit error,
             input longint access_at = -1);
    dmg_apb_request_t  request;
    dmg_apb_response_t response;
    request.write = 1'b1;
    request.addr  = addr;
    request.data  = data;
    request.strb  = strb;
    transfer(request, response, access_at);
    error = response.error;
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit error,
            input longint access_at = -1);
    dmg_apb_request_t  request;
    dmg_apb_response_t response;
    request.write = 1'b0;
    request.addr  = addr;
    request.data  = '0;
    request.strb  = '0;
    transfer(request, response, access_at);
    data  = response.data;
    error = response.error;
  endtask
endclass
