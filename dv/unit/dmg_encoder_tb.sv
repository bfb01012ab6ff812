// =============================================================================
// dmg_encoder_tb.sv : encoder testbench with a reference model and H check
// =============================================================================

module dmg_encoder_tb
  import dmg_pkg::*;
#(
    parameter int SEED   = 1,
    parameter int FRAMES = 40
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int RING        = 4;  // frames kept by the model

  // Empty slots of the Codec Specification, section 11.4, the same in every
  // build: G = 19, and the first frame after reset starts in slot L_R + G
  // or later, with L_R = 64 the L of the reset set
  localparam int EMPTY_SLOTS = 19;
  localparam int GRID_WAIT   = 64 + EMPTY_SLOTS;
  localparam int CHANGE_WAIT = EMPTY_SLOTS + 1;
  // verilog_format: on

  typedef logic [M-1:0] column_t;

  // Source beat kinds of a frame
  typedef enum int {
    KIND_NORMAL  = 0,
    KIND_EARLY   = 1,  // TLAST before its due beat
    KIND_MISSING = 2   // no TLAST on the due beat, then excess beats
  } kind_e;

  typedef enum int {
    IN_FIRST = 0,
    IN_FRAME = 1,
    IN_DROP  = 2
  } in_state_e;

  typedef struct {
    int                frame;
    int                pos;
    int                beat;
    logic [INFO_W-1:0] data;
  } stored_t;

  typedef struct {
    bit active;
    int frame;
    int pos;
    bit first;
    bit tail;
    bit last;
    bit new_set;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // verilog_format: off
  logic                   clk;
  logic                   rst_n;
  logic                   s_info_tvalid;
  logic                   s_info_tready;
  logic [     INFO_W-1:0] s_info_tdata;
  logic                   s_info_tlast;
  enc_ctrl_t              ctrl;
  enc_status_t            status;
  enc_table_req_t         table_req;
  enc_table_rsp_t         table_rsp;
  logic                   m_coded_tvalid;
  logic [    CODED_W-1:0] m_coded_tdata;
  logic [LINE_USER_W-1:0] m_coded_tuser;
  logic                   m_coded_tlast;

  // Decoder side of the code table, unused here
  cfg_t                         applied;
  logic [CONTEXTS-1:0][I_W-1:0] ctx_iter;
  issue_t     [R-1:0]           issue;
  group_hot_t [R-1:0]           issue_hot;
  query_edges_t                 query_edges;
  // verilog_format: on

  dmg_encoder dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (ctrl),
      .status        (status),
      .table_req     (table_req),
      .table_rsp     (table_rsp),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  dmg_code_table #(
      .ENCODER(1'b1)
  ) u_code_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_start('0),
      .pending    (CFG_RESET),
      .applied    (applied),
      .ctx_iter   (ctx_iter),
      .issue_req  ('0),
      .issue      (issue),
      .issue_hot  (issue_hot),
      .query_req  ('0),
      .query_edges(query_edges),
      .enc_req    (table_req),
      .enc_rsp    (table_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed;
  int failed;
  int frames_checked;
  int late_seen;
  int last_err_seen;
  int new_set_seen;
  int held_seen;
  int resets_done;
  int first_after_reset;
  int change_gaps;
  int reset_gaps_exact;
  int change_gaps_exact;
  int same_clock_takes;
  int late_tlasts;
  int long_periods;
  int start_with_first;
  int frames_of_j[J_MAX+1];
  int j_switches;
  int frames_of_q[QUARTERS+1];
  int z_switches;
  int shortest_slots;
  int edge_shift_frames;
  int punct_frames;
  int punct_tails;
  int punct_phase[4];
  int below_4q_frames;
  int at_3q_frames;
  int family_frames[5];
  int mask_switches;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("%0t: FAIL %s", $time, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Code, from the Codec Specification sections 3 and 11.5
  // ---------------------------------------------------------------------------
  // Bit r of the result is bit (r + shift) mod Z of the value, for r below Z
  function automatic column_t rotate(input column_t value, input int shift, input int size);
    column_t result;
    result = '0;
    for (int r = 0; r < size; r++) begin
      result[r] = value[(r+shift)%size];
    end
    return result;
  endfunction

  function automatic int size_of_set(input cfg_t set);
    return int'(set.z);
  endfunction

  // Quarters Q = 4Z/M, coded beats 4Q, information beats Q
  function automatic int quarters_of(input cfg_t set);
    return 4 * int'(set.z) / M;
  endfunction

  // Parity beats that position pos of a frame sends, in send order, from
  // the Codec Specification, section 13.2: beats below 2Q whose bit is clear
  // in the mask of phase pos mod 4
  function automatic void sent_beats_of(input cfg_t set, input int pos, ref int list[$]);
    int q;
    q = quarters_of(set);
    list.delete();
    for (int n = 0; n < 2 * q; n++) begin
      if (!set.pm[pos%4][n]) begin
        list.push_back(n);
      end
    end
  endfunction

  function automatic int sent_count_of(input cfg_t set, input int pos);
    int list[$];
    sent_beats_of(set, pos, list);
    return list.size();
  endfunction

  // Masks of member m of the nested family at Q quarters, section 13.5
  function automatic punct_set_t family_masks(input int member, input int q);
    punct_set_t masks;
    int         order[4] = '{0, 2, 1, 3};
    int         taken;
    masks = '0;
    taken = 0;
    for (int r = 0; r < q; r++) begin
      foreach (order[k]) begin
        if (taken < member * q) begin
          masks[order[k]][(order[k] % 2 == 0) ? 2 * r + 1 : 2 * r] = 1'b1;
          taken++;
        end
      end
    end
    return masks;
  endfunction

  // Most parity beats that a phase sends, n_max of section 13.2
  function automatic int most_sent(input cfg_t set);
    int most;
    most = 0;
    for (int e = 0; e < 4; e++) begin
      if (sent_count_of(set, e) > most) begin
        most = sent_count_of(set, e);
      end
    end
    return most;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  // Grid
  // verilog_format: off
  int        cyc;
  int        period;
  int        slot;
  int        last_slot;  // slot of the newest frame's last position
  slot_t     cur;         // position sent in this slot
  slot_t     cmp;         // position of the next slot, its parity worked out now
  slot_t     nxt;         // position decided at the cutoff of this slot

  // Sets
  cfg_t      newest;
  cfg_t      send_set;
  cfg_t      frame_set   [RING];
  bit        frame_took  [RING];
  bit        frame_started[RING];
  int        frame_cut   [RING];

  // Input
  in_state_e in_state;
  int        in_frame;  // 0 before the first frame
  int        in_pos;
  int        in_beat;
  stored_t   buffer      [$];

  // Coded columns of the model and as seen at the port
  column_t   model_col   [RING][L_MAX][COLS];
  column_t   port_col    [RING][L_MAX][COLS];
  int        port_beats  [RING];

  // Empty slots as seen at the port: cycles since reset, and the cycle and
  // set of the last TLAST (-1 when none was sent since reset)
  int        port_cycle;
  int        port_last_cycle;
  int        port_last_offset;
  cfg_t      port_last_set;
  int        port_reset_exact;
  int        port_change_exact;
  // verilog_format: on

  // Register file stand-in, the pending set is written by the model only
  logic      enable;
  logic      pending_valid;
  cfg_t      pending;
  int        apply_count;
  int        apply_seen;
  cfg_t      apply_set;

  assign ctrl = '{pending_valid: pending_valid, pending: pending, enable: enable};

  function automatic int ring(input int frame);
    return frame % RING;
  endfunction

  function automatic void model_reset();
    cyc       = 0;
    period    = int'(CFG_RESET.p);
    slot      = 0;
    last_slot = -1;
    cur       = '{default: 0};
    cmp       = '{default: 0};
    nxt       = '{default: 0};
    newest    = CFG_RESET;
    send_set  = CFG_RESET;
    in_state  = IN_FIRST;
    in_pos    = 0;
    in_beat   = 0;
    buffer.delete();
    for (int f = 0; f < RING; f++) begin
      frame_started[f] = 1'b1;
      port_beats[f]    = 0;
    end
    // The input's previous frame counts as started after reset
    if (in_frame != 0) begin
      frame_started[ring(in_frame)] = 1'b1;
    end
  endfunction

  // Tail positions of a frame, the last J-1, carry no information
  function automatic int tail_count(input cfg_t set);
    return int'(set.j) - 1;
  endfunction

  // Parity of position pos of a frame, from its info column and the model's
  // columns of the J-1 positions before it in the same frame
  function automatic column_t parity_of(input int frame, input int pos, input column_t info);
    cfg_t    set;
    column_t sigma;
    column_t result;
    int      e;

    int      z;

    set   = frame_set[ring(frame)];
    z     = size_of_set(set);
    e     = pos % int'(set.t);
    sigma = rotate(info, int'(set.shifts[e][0][0]), z);
    for (int j = 1; j < int'(set.j); j++) begin
      if (pos - j >= 0) begin
        for (int c = 0; c < COLS; c++) begin
          sigma ^= rotate(model_col[ring(frame)][pos-j][c],
                          int'(set.shifts[(pos-j)%int'(set.t)][j][c]), z);
        end
      end
    end
    result = '0;
    for (int k = 0; k < z; k++) begin
      result[k] = sigma[(k-int'(set.shifts[e][0][1])+z)%z];
    end
    return result;
  endfunction

  // H·c of a frame as sent at the port, or of the model's own columns,
  // every check of every row block
  function automatic int unsat_checks(input int frame, input bit of_model = 1'b0);
    cfg_t    set;
    int      l;
    int      z;
    int      count;
    bit      bit_sum;
    column_t column;

    set   = frame_set[ring(frame)];
    l     = int'(set.l);
    z     = size_of_set(set);
    count = 0;
    for (int t = 0; t < l; t++) begin
      for (int r = 0; r < z; r++) begin
        bit_sum = 1'b0;
        for (int j = 0; j < int'(set.j); j++) begin
          if (t - j >= 0) begin
            for (int c = 0; c < COLS; c++) begin
              column = of_model ? model_col[ring(frame)][t-j][c] : port_col[ring(frame)][t-j][c];
              bit_sum ^= column[(r+int'(set.shifts[(t-j)%int'(set.t)][j][c]))%z];
            end
          end
        end
        count += int'(bit_sum);
      end
    end
    return count;
  endfunction

  // A first frame after reset starts no earlier than slot L_R + G, all at
  // the reset P of 16. A frame that changes W or P starts no earlier than
  // slot g + G + 1, where the previous frame sent its TLAST in cycle
  // port_last_offset of slot g, and the slots between run at the previous
  // frame's P.
  function automatic void check_empty_slots(input cfg_t set);
    int distance;
    int period_before;
    if (port_last_cycle < 0) begin
      check(port_cycle >= GRID_WAIT * 16, $sformatf(
            "first frame after reset at cycle %0d, before slot %0d", port_cycle, GRID_WAIT));
      if (port_cycle == GRID_WAIT * 16) begin
        port_reset_exact++;
      end
    end else if ((set.w != port_last_set.w) || (set.p != port_last_set.p)) begin
      period_before = int'(port_last_set.p);
      distance = port_cycle - port_last_cycle + port_last_offset;
      check((distance % period_before == 0) && (distance / period_before >= CHANGE_WAIT), $sformatf(
            "frame changing W or P %0d cycles after the last TLAST at P = %0d",
            port_cycle - port_last_cycle,
            period_before
            ));
      if (distance == CHANGE_WAIT * period_before) begin
        port_change_exact++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, one step per clock
  // ---------------------------------------------------------------------------
  bit accepted_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!s_info_tready && !m_coded_tvalid, "TREADY and coded TVALID low in reset");
      model_reset();
      port_cycle      = 0;
      port_last_cycle = -1;
      apply_seen      = apply_count;
      pending_valid <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      model_step();
      accepted_q <= s_info_tvalid && s_info_tready;
    end
  end

  task automatic model_step();
    bit                     exp_valid;
    logic [    CODED_W-1:0] exp_data;
    logic [LINE_USER_W-1:0] exp_user;
    bit                     exp_last;
    bit                     ready;
    bit                     accept;
    bit                     exp_first;
    bit                     exp_take;
    bit                     exp_last_err;
    int                     exp_late;
    int                     f;
    int                     q_cur;
    int                     sent_cur[$];
    int                     beats_cur;

    // The set of the newest frame shows one clock after its take
    check(status.applied === newest, "applied set of the newest frame");

    // Coded beat of this cycle, 2Q information beats and then the sent
    // parity beats back to back from cycle 2Q
    q_cur = cur.active ? quarters_of(frame_set[ring(cur.frame)]) : 4;
    sent_cur.delete();
    if (cur.active) begin
      sent_beats_of(frame_set[ring(cur.frame)], cur.pos, sent_cur);
    end
    beats_cur = 2 * q_cur + sent_cur.size();
    exp_valid = cur.active && (cyc < beats_cur) && (!cur.tail || (cyc >= 2 * q_cur));
    exp_data  = '0;
    exp_user  = '0;
    exp_last  = 1'b0;
    if (exp_valid) begin
      f = ring(cur.frame);
      exp_data = (cyc < 2 * q_cur) ? model_col[f][cur.pos][0][cyc*CODED_W+:CODED_W]
                                   : model_col[f][cur.pos][1][sent_cur[cyc-2*q_cur]*CODED_W+:CODED_W];
      exp_user[USER_SOF] = cur.first && (cyc == 0);
      exp_user[USER_NEWSET] = cur.first && cur.new_set && (cyc == 0);
      exp_last = cur.last && (cyc == beats_cur - 1);
    end
    check(m_coded_tvalid === exp_valid, $sformatf(
          "coded TVALID %b, expected %b at slot %0d cycle %0d", m_coded_tvalid, exp_valid, slot, cyc
          ));
    check({m_coded_tdata, m_coded_tuser, m_coded_tlast} === {exp_data, exp_user, exp_last},
          $sformatf(
          "coded beat %h/%b/%b, expected %h/%b/%b at slot %0d cycle %0d",
          m_coded_tdata,
          m_coded_tuser,
          m_coded_tlast,
          exp_data,
          exp_user,
          exp_last,
          slot,
          cyc
          ));
    if (m_coded_tvalid && m_coded_tuser[USER_SOF] && cur.active) begin
      check_empty_slots(frame_set[ring(cur.frame)]);
    end
    if (m_coded_tvalid && m_coded_tlast && cur.active) begin
      port_last_cycle  = port_cycle;
      port_last_offset = cyc;
      port_last_set    = frame_set[ring(cur.frame)];
    end
    port_cycle++;

    if (m_coded_tvalid && cur.active && (cyc < beats_cur)) begin
      f = ring(cur.frame);
      if (cyc < 2 * q_cur) begin
        port_col[f][cur.pos][0][cyc*CODED_W+:CODED_W] = m_coded_tdata;
      end else begin
        port_col[f][cur.pos][1][sent_cur[cyc-2*q_cur]*CODED_W+:CODED_W] = m_coded_tdata;
      end
      port_beats[f]++;
      if (exp_last) begin
        int expected_beats;
        int punct_beats;
        int list[$];

        // Punctured beats never reach the port, so the H check of the port
        // columns takes them from the model
        expected_beats = 0;
        punct_beats    = 0;
        for (int p = 0; p < int'(frame_set[f].l); p++) begin
          sent_beats_of(frame_set[f], p, list);
          expected_beats += list.size();
          if (p < int'(frame_set[f].l) - tail_count(frame_set[f])) begin
            expected_beats += 2 * q_cur;
          end
          for (int n = 0; n < 2 * q_cur; n++) begin
            if (!(n inside {list})) begin
              port_col[f][p][1][n*CODED_W+:CODED_W] = model_col[f][p][1][n*CODED_W+:CODED_W];
              punct_beats++;
              punct_phase[p%4]++;
              if (p >= int'(frame_set[f].l) - tail_count(frame_set[f])) begin
                punct_tails++;
              end
            end
          end
        end
        if (punct_beats > 0) begin
          punct_frames++;
          if (int'(frame_set[f].p) < 4 * q_cur) begin
            below_4q_frames++;
          end
          if (int'(frame_set[f].p) == 3 * q_cur) begin
            at_3q_frames++;
          end
          for (int m = 1; m <= 4; m++) begin
            if (frame_set[f].pm == family_masks(m, q_cur)) begin
              family_frames[m]++;
            end
          end
        end
        for (
            int p = int'(frame_set[f].l) - tail_count(frame_set[f]); p < int'(frame_set[f].l); p++
        ) begin
          port_col[f][p][0] = '0;
        end
        check(port_beats[f] == expected_beats, $sformatf(
              "frame %0d sent %0d beats at J = %0d, Z = %0d",
              cur.frame,
              port_beats[f],
              frame_set[f].j,
              frame_set[f].z
              ));
        check(
            unsat_checks(cur.frame, 1'b1) == 0, $sformatf(
            "model frame %0d fails H·c = 0 in %0d checks", cur.frame, unsat_checks(cur.frame, 1'b1)
            ));
        check(unsat_checks(cur.frame) == 0, $sformatf(
              "frame %0d fails H·c = 0 in %0d checks", cur.frame, unsat_checks(cur.frame)));
        frames_checked++;
        frames_of_j[frame_set[f].j]++;
        frames_of_q[q_cur]++;
        if (frame_set[f].p == P_W'(P_MIN)) begin
          shortest_slots++;
        end
        if (has_edge_shift(frame_set[f])) begin
          edge_shift_frames++;
        end
      end
    end

    // Information input
    ready = (in_state == IN_DROP) ||
            ((buffer.size() < INFO_BUFFER) &&
             !((in_state == IN_FIRST) && (!ctrl.enable || !frame_started[ring(in_frame)])));
    check(s_info_tready === ready, $sformatf(
          "TREADY %b, expected %b at slot %0d cycle %0d", s_info_tready, ready, slot, cyc));
    if (!ready && s_info_tvalid) begin
      held_seen++;
    end

    accept = s_info_tvalid && ready;
    if (accept && (slot == 0) && (cyc == 0)) begin
      first_after_reset++;
    end
    exp_first    = 1'b0;
    exp_take     = 1'b0;
    exp_last_err = 1'b0;
    if (accept) begin
      if (in_state == IN_DROP) begin
        if (s_info_tlast) begin
          in_state = IN_FIRST;
        end
      end else begin
        bit due;
        bit late;

        if (in_state == IN_FIRST) begin
          exp_first = 1'b1;
          exp_take  = ctrl.pending_valid;
          in_frame++;
          f                = ring(in_frame);
          frame_set[f]     = ctrl.pending_valid ? ctrl.pending : newest;
          frame_took[f]    = ctrl.pending_valid;
          frame_started[f] = 1'b0;
          frame_cut[f]     = -1;
          port_beats[f]    = 0;
          newest           = frame_set[f];
          in_pos           = 0;
          in_beat          = 0;
          in_state         = IN_FRAME;
        end
        f = ring(in_frame);
        due = (in_pos == int'(frame_set[f].l) - int'(frame_set[f].j)) &&
            (in_beat == quarters_of(frame_set[f]) - 1);
        late = frame_started[f] && (in_pos <= frame_cut[f]);
        if (late && s_info_tlast) begin
          late_tlasts++;
        end
        if (!late) begin
          buffer.push_back('{frame: in_frame, pos: in_pos, beat: in_beat, data: s_info_tdata});
        end
        exp_last_err = (s_info_tlast != due);
        if (s_info_tlast) begin
          in_state = IN_FIRST;
        end else if (due) begin
          in_state = IN_DROP;
        end else begin
          in_beat++;
          if (in_beat == quarters_of(frame_set[f])) begin
            in_beat = 0;
            in_pos++;
          end
        end
      end
    end

    // Cutoff of the slot after the next
    exp_late = 0;
    if (cyc == period - 2) begin
      bit cont;
      bit waiting;
      bit present;
      bit changes;
      bit start;

      f = ring(in_frame);
      cont = cmp.active && !cmp.last;
      waiting = (in_frame != 0) && !frame_started[f];
      present = waiting && ((in_state != IN_FRAME) || (in_pos > 0));
      changes = (frame_set[f].w != send_set.w) || (frame_set[f].p != send_set.p);
      start   = !cont && present && (slot + 2 >= GRID_WAIT) &&
                (!changes || (slot + 2 >= last_slot + CHANGE_WAIT));
      if (start && changes) begin
        change_gaps++;
      end

      // Starts that the empty-slot rules held back to their first allowed slot
      if (start && (slot + 2 == GRID_WAIT)) begin
        reset_gaps_exact++;
      end
      if (start && changes && (slot + 2 == last_slot + CHANGE_WAIT) && (slot + 2 > GRID_WAIT)) begin
        change_gaps_exact++;
      end
      if (start && exp_first) begin
        start_with_first++;
      end
      if (start && cmp.active && cmp.last && (frame_set[f].j != send_set.j)) begin
        j_switches++;
      end
      if (start && cmp.active && cmp.last && (frame_set[f].z != send_set.z)) begin
        z_switches++;
      end
      if (start && cmp.active && cmp.last && (frame_set[f].pm != send_set.pm)) begin
        mask_switches++;
      end

      nxt = '{default: 0};
      if (cont) begin
        nxt.active = 1'b1;
        nxt.frame  = cmp.frame;
        nxt.pos    = cmp.pos + 1;
      end else if (start) begin
        nxt.active       = 1'b1;
        nxt.frame        = in_frame;
        nxt.pos          = 0;
        frame_started[f] = 1'b1;
        send_set         = frame_set[f];
        if (int'(send_set.p) > 24) begin
          long_periods++;
        end
      end

      if (nxt.active) begin
        int      g;
        int      l;
        column_t info;
        stored_t kept [$];

        g           = ring(nxt.frame);
        l           = int'(frame_set[g].l);
        nxt.first   = (nxt.pos == 0);
        nxt.tail    = (nxt.pos >= l - tail_count(frame_set[g]));
        nxt.last    = (nxt.pos == l - 1);
        nxt.new_set = frame_took[g];
        if (nxt.last) begin
          last_slot = slot + 2;
        end
        info = '0;
        if (!nxt.tail) begin
          foreach (buffer[n]) begin
            if ((buffer[n].frame == nxt.frame) && (buffer[n].pos == nxt.pos)) begin
              info[buffer[n].beat*INFO_W+:INFO_W] = buffer[n].data;
              if (accept && (n == buffer.size() - 1)) begin
                same_clock_takes++;
              end
            end else begin
              kept.push_back(buffer[n]);
            end
          end
          buffer = kept;
          if ((in_frame == nxt.frame) && (in_state == IN_FRAME)) begin
            for (int b = 0; b < quarters_of(frame_set[g]); b++) begin
              if ((nxt.pos > in_pos) || ((nxt.pos == in_pos) && (b >= in_beat))) begin
                exp_late++;
              end
            end
          end
        end
        frame_cut[g]             = nxt.pos;
        model_col[g][nxt.pos][0] = info;
        model_col[g][nxt.pos][1] = parity_of(nxt.frame, nxt.pos, info);
      end
    end

    check(
        (status.frame_start === exp_first) && (status.take === exp_take) &&
          (status.last_err === exp_last_err) && (int'(status.late_beats) == exp_late),
        $sformatf(
        "status first %b take %b last_err %b late %0d, expected %b %b %b %0d at slot %0d cycle %0d",
        status.frame_start,
        status.take,
        status.last_err,
        status.late_beats,
        exp_first,
        exp_take,
        exp_last_err,
        exp_late,
        slot,
        cyc
        ));
    late_seen += exp_late;
    last_err_seen += int'(exp_last_err);

    // Grid, P follows the slot that sends position 0 of a frame
    if (cyc == period - 1) begin
      cyc = 0;
      slot++;
      cur = cmp;
      cmp = nxt;
      nxt = '{default: 0};
      if (cur.active && cur.first) begin
        period = int'(frame_set[ring(cur.frame)].p);
      end
      if (cur.active && cur.first && cur.new_set) begin
        new_set_seen++;
      end
    end else begin
      cyc++;
    end

    // The register file stand-in clears its pending set on a take, and an
    // APPLY of this clock stays pending
    if (apply_count != apply_seen) begin
      apply_seen = apply_count;
      pending       <= apply_set;
      pending_valid <= 1'b1;
    end else if (exp_take) begin
      pending_valid <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Information source
  // ---------------------------------------------------------------------------
  kind_e kind;
  int    beats_sent;
  int    early_at;
  int    pause_percent;
  int    pause_left;
  bit    source_on;
  int    directed_count;
  int    directed_done;

  function automatic void new_frame_kind();
    int draw;
    draw       = $urandom_range(99);
    kind       = (draw < 70) ? KIND_NORMAL : (draw < 85) ? KIND_EARLY : KIND_MISSING;
    early_at   = $urandom_range(4 * (L_MIN - int'(tails(J_W'(J_MAX)))) - 2);
    beats_sent = 0;
  endfunction

  // TLAST of the beat about to be shown, from the model's count of the frame
  function automatic bit tlast_of_next();
    bit due;
    if (in_state == IN_DROP) begin
      return ($urandom_range(2) == 0);
    end
    if (in_state == IN_FIRST) begin
      return (kind == KIND_EARLY) && (early_at == 0);
    end
    due = (in_pos == int'(frame_set[ring(in_frame)].l) - int'(frame_set[ring(in_frame)].j)) &&
        (in_beat == quarters_of(frame_set[ring(in_frame)]) - 1);
    case (kind)
      KIND_EARLY:   return beats_sent == early_at;
      KIND_MISSING: return 1'b0;
      default:      return due;
    endcase
  endfunction

  task automatic show_beat();
    s_info_tvalid <= 1'b1;
    s_info_tdata <= INFO_W'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    s_info_tlast <= tlast_of_next();
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      // A beat shown through reset is taken in the first cycle after it
      new_frame_kind();
      pause_left <= 0;
      if (source_on && ($urandom_range(1) == 1)) begin
        show_beat();
      end else begin
        s_info_tvalid <= 1'b0;
      end
    end else begin
      if (accepted_q) begin
        if (s_info_tlast) begin
          new_frame_kind();
        end else begin
          beats_sent++;
        end
      end
      if ((directed_count != directed_done) && (in_state == IN_FIRST) &&
          (!s_info_tvalid || accepted_q)) begin
        // A one-beat frame in the cutoff clock of a free slot, so that it
        // takes its set and starts in the same clock
        if ((cyc == period - 2) && (slot + 2 >= GRID_WAIT) && (!cmp.active || cmp.last)) begin
          s_info_tvalid <= 1'b1;
          s_info_tdata  <= INFO_W'($urandom);
          s_info_tlast  <= 1'b1;
          directed_done <= directed_done + 1;
        end else begin
          s_info_tvalid <= 1'b0;
        end
      end else if (!s_info_tvalid || accepted_q) begin
        if (!source_on) begin
          s_info_tvalid <= 1'b0;
        end else if (pause_left > 0) begin
          pause_left    <= pause_left - 1;
          s_info_tvalid <= 1'b0;
        end else if ($urandom_range(99) < pause_percent) begin
          s_info_tvalid <= 1'b0;
          if ($urandom_range(199) == 0) begin
            pause_left <= $urandom_range(4 * P_MIN, P_MIN);
          end
        end else begin
          show_beat();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // Whether an entry in use is 0 or Z-1
  function automatic bit has_edge_shift(input cfg_t set);
    bit found;
    found = 1'b0;
    for (int e = 0; e < int'(set.t); e++) begin
      for (int j = 0; j < int'(set.j); j++) begin
        for (int c = 0; c < COLS; c++) begin
          if ((set.shifts[e][j][c] == '0) || (int'(set.shifts[e][j][c]) == int'(set.z) - 1)) begin
            found = 1'b1;
          end
        end
      end
    end
    return found;
  endfunction

  // Masks of a set: none, a member of the nested family, or random bits,
  // some of them at and above 2Q
  function automatic punct_set_t random_masks(input int q);
    punct_set_t masks;
    case ($urandom_range(2))
      0: masks = '0;
      1: masks = family_masks($urandom_range(4, 1), q);
      default: begin
        for (int e = 0; e < 4; e++) begin
          for (int n = 0; n < PARITY_BEATS; n++) begin
            masks[e][n] = ($urandom_range(4) < 2);
          end
        end
      end
    endcase
    return masks;
  endfunction

  // Punctures more beats until every phase sends at most the beats that
  // fit, and unpunctures one when a phase sends none, so APPLY would take
  // the set (Codec Specification, section 13.2)
  function automatic void fit_masks(ref cfg_t set);
    int q;
    int room;
    int list[$];
    q    = quarters_of(set);
    room = int'(set.p) - 2 * q;
    for (int e = 0; e < 4; e++) begin
      sent_beats_of(set, e, list);
      if (list.size() == 0) begin
        set.pm[e][$urandom_range(2*q-1)] = 1'b0;
        sent_beats_of(set, e, list);
      end
      while (list.size() > room) begin
        set.pm[e][list[$urandom_range(list.size()-1)]] = 1'b1;
        sent_beats_of(set, e, list);
      end
    end
  endfunction

  // A set of Q quarters (0 draws one) at P of at least 3Q, with masks that
  // fit it. A shortest slot P = 8 is drawn often, since it leaves the
  // rotator no idle cycle.
  function automatic cfg_t random_set(input bit keep_grid, input bit long_period = 1'b0,
                                      input int quarters = 0);
    cfg_t set;
    int   q;
    int   z;
    set.i = I_W'($urandom_range(I_MAX, 1));
    set.t = T_W'($urandom_range(T_MAX, 1));
    set.j = J_W'($urandom_range(J_MAX, J_MIN));
    set.w = keep_grid ? newest.w : W_W'($urandom_range(W_MAX, W_MIN));
    if (keep_grid) begin
      set.p = newest.p;
    end else if (long_period || ($urandom_range(4) == 0)) begin
      set.p = P_W'($urandom_range(P_MAX, 25));
    end else if ($urandom_range(2) == 0) begin
      set.p = P_W'(P_MIN);
    end else begin
      set.p = P_W'($urandom_range(24, P_MIN));
    end
    q = (quarters != 0) ? quarters : $urandom_range(QUARTERS, 1);
    while (3 * q > int'(set.p)) begin
      q--;
    end
    z      = q * M / QUARTERS;
    set.z  = Z_W'(z);
    set.es = 1'b0;
    set.pm = random_masks(q);
    fit_masks(set);
    // Long frames only at short slots, to bound the run
    if ((set.p <= P_W'(24)) && ($urandom_range(4) == 0)) begin
      set.l = L_W'($urandom_range(L_MAX, 41));
    end else begin
      set.l = L_W'($urandom_range(40, L_MIN));
    end
    for (int e = 0; e < T_MAX; e++) begin
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          case ($urandom_range(
              5
          ))
            0:       set.shifts[e][j][c] = '0;
            1:       set.shifts[e][j][c] = shift_t'(z - 1);
            default: set.shifts[e][j][c] = shift_t'($urandom_range(z - 1));
          endcase
        end
      end
    end
    return set;
  endfunction

  task automatic apply(input cfg_t set);
    @(negedge clk);
    apply_set = set;
    apply_count++;
  endtask

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_frames(input int count);
    int target;
    target = frames_checked + count;
    while (frames_checked < target) begin
      @(posedge clk);
    end
  endtask

  task automatic pulse_reset();
    // Asserted between clock edges, released after a falling edge
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    resets_done++;
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    rst_n          = 1'b0;
    s_info_tvalid  = 1'b0;
    s_info_tdata   = '0;
    s_info_tlast   = 1'b0;
    enable         = 1'b1;
    pending        = CFG_RESET;
    pending_valid  = 1'b0;
    apply_count    = 0;
    directed_count = 0;
    directed_done  = 0;
    in_frame       = 0;
    source_on      = 1'b1;
    pause_percent  = 0;
    new_frame_kind();
    kind = KIND_NORMAL;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset set, a source that never pauses
    wait_frames(3);

    // New tables at the same W and P, frames back to back, short pauses
    pause_percent = 20;
    for (int n = 0; n < 4; n++) begin
      apply(random_set(1'b1));
      wait_frames(1);
    end

    // J = 3 and J = 4 in turn at the same W and P, frames back to back
    pause_percent = 0;
    for (int n = 0; n < 6; n++) begin
      cfg_t set;
      set   = random_set(1'b1);
      set.j = J_W'((n % 2 == 0) ? J_MIN : J_MAX);
      apply(set);
      wait_frames(1);
    end
    pause_percent = 20;

    // Every Z in turn at the same W and P, frames back to back
    pause_percent = 0;
    for (int n = 0; n < 6; n++) begin
      apply(random_set(1'b1, 1'b0, (n % QUARTERS) + 1));
      wait_frames(1);
    end

    // The shortest slot, then frames of Z = M/4 and M/2 back to back in it
    apply(random_set(1'b0, 1'b0, 2));
    for (int n = 0; n < 4; n++) begin
      cfg_t set;
      set   = random_set(1'b1, 1'b0, (n % 2) + 1);
      set.p = P_W'(P_MIN);
      apply(set);
      wait_frames(1);
    end
    pause_percent = 20;

    // W or P changes, with the empty slots before the frame that changes
    for (int n = 0; n < 3; n++) begin
      apply(random_set(1'b0, n == 0));
      wait_frames(2);
    end

    // A slow source: late beats, TLAST on late beats
    pause_percent = 85;
    wait_frames(4);

    // A slow source at the shortest slot, where 2Q beats are due every P
    // cycles and the cutoff lies two slots ahead
    for (int n = 0; n < 2; n++) begin
      cfg_t set;
      set   = random_set(1'b0, 1'b0, 2 - n);
      set.p = P_W'(P_MIN);
      apply(set);
      pause_percent = 0;
      wait_frames(1);
      pause_percent = 90 - 30 * n;
      wait_frames(3);
    end

    // Encoder disabled between frames and enabled again
    pause_percent = 30;
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      enable <= 1'b0;
      run_cycles($urandom_range(40 * P_MIN, 2 * P_MIN));
      @(negedge clk);
      enable <= 1'b1;
      wait_frames(1);
    end

    // Reset in mid-traffic, a beat in the first cycle after it
    for (int n = 0; n < 3; n++) begin
      run_cycles($urandom_range(30 * P_MIN, P_MIN));
      pulse_reset();
      apply(random_set(1'b0));
      wait_frames(1);
    end

    // A frame that starts in the clock of its first beat, with and without
    // a set pending
    for (int n = 0; n < 2; n++) begin
      if (n == 1) begin
        apply(random_set(1'b1));
      end
      directed_count++;
      wait (directed_done == directed_count);
      wait_frames(1);
    end

    // Member 4 of the family at its smallest P, Z = M at P = 12 and then
    // Z = 3M/4 at P = 12 back to back and at P = 9
    pause_percent = 0;
    for (int n = 0; n < 3; n++) begin
      cfg_t set;
      set    = random_set(n == 1, 1'b0, (n == 0) ? 4 : 3);
      set.p  = P_W'((n == 2) ? 9 : 12);
      set.z  = Z_W'(((n == 0) ? 4 : 3) * M / QUARTERS);
      set.pm = family_masks(4, quarters_of(set));
      apply(set);
      wait_frames(n == 1 ? 1 : 2);
    end

    // One parity beat per phase at Z = 3M/4 and P = 3Q, with every phase at
    // L - 1
    for (int n = 0; n < 4; n++) begin
      cfg_t set;
      int   q;
      set   = random_set(n != 0, 1'b0, 3);
      set.z = Z_W'(3 * M / QUARTERS);
      q     = quarters_of(set);
      set.p = P_W'(3 * q);
      set.l = L_W'(4 * $urandom_range(9, 4) + n);
      for (int e = 0; e < 4; e++) begin
        set.pm[e] = '1;
        set.pm[e][$urandom_range(2*q-1)] = 1'b0;
      end
      apply(set);
      wait_frames(1);
    end
    pause_percent = 20;

    // Random mix up to the frame count
    while (frames_checked < FRAMES) begin
      pause_percent = $urandom_range(3) * 25;
      if ($urandom_range(2) == 0) begin
        apply(random_set($urandom_range(1)));
      end
      wait_frames(1);
    end
    run_cycles(4 * P_MIN);

    check(frames_checked >= FRAMES, "frames H-checked");
    check(late_seen > 0, "late beats were encoded as zero");
    check(late_tlasts > 0, "TLAST was honoured on a late beat");
    check(last_err_seen > 0, "TLAST errors were seen");
    check(new_set_seen > 0, "frames marked as a new set");
    check(held_seen > 0, "TREADY held a beat back");
    check(change_gaps > 0, "frames changing W or P waited for their empty slots");
    check(reset_gaps_exact > 0 && port_reset_exact > 0,
          "a first frame after reset started in slot 83 exactly");
    check(change_gaps_exact > 0 && port_change_exact > 0,
          "a frame changing W or P started after exactly 19 empty slots");
    check(first_after_reset > 0, "a beat was accepted in the first cycle after reset");
    check(long_periods > 0, "frames at P above 24");
    check(start_with_first > 0, "a frame started in the clock of its first beat");
    check(frames_of_j[J_MIN] > 0 && frames_of_j[J_MAX] > 0, "frames of both J were H-checked");
    check(j_switches > 0, "frames of another J ran back to back");
    check(z_switches > 0, "frames of another Z ran back to back");
    for (int q = 1; q <= QUARTERS; q++) begin
      check(frames_of_q[q] > 0, $sformatf("frames of Q = %0d were H-checked", q));
    end
    check(shortest_slots > 0, "frames at P = 8 were H-checked");
    check(punct_frames > 0 && punct_tails > 0, "punctured frames and tails were H-checked");
    for (int e = 0; e < 4; e++) begin
      check(punct_phase[e] > 0, $sformatf("beats of phase %0d were punctured", e));
    end
    check(below_4q_frames > 0, "punctured frames at P below 4Q");
    check(family_frames[4] > 0, "frames of family member 4");
    check(mask_switches > 0, "frames of other masks ran back to back");
    check(edge_shift_frames > 0, "frames with shifts 0 and Z-1 were H-checked");
    $display(
        "dmg_encoder_tb M=%0d: %0d frames H-checked, %0d late beats, %0d TLAST errors, %0d resets",
        M, frames_checked, late_seen, last_err_seen, resets_done);
    $display(
        "dmg_encoder_tb M=%0d: %0d beats taken in their own cutoff clock, %0d TLAST on late beats, %0d frames at P above 24, %0d starts with the first beat",
        M, same_clock_takes, late_tlasts, long_periods, start_with_first);
    $display(
        "dmg_encoder_tb M=%0d: %0d frames at J = 3, %0d at J = 4, %0d back-to-back changes of J",
        M, frames_of_j[J_MIN], frames_of_j[J_MAX], j_switches);
    $display(
        "dmg_encoder_tb M=%0d: frames at Q = 1 to 4: %0d %0d %0d %0d, %0d back-to-back changes of Z, %0d at P = 8, %0d with shifts 0 or Z-1",
        M, frames_of_q[1], frames_of_q[2], frames_of_q[3], frames_of_q[4], z_switches,
        shortest_slots, edge_shift_frames);
    $display(
        "dmg_encoder_tb M=%0d: %0d first frames after reset in slot %0d, %0d frames changing W or P after exactly %0d empty slots",
        M, port_reset_exact, GRID_WAIT, port_change_exact, EMPTY_SLOTS);
    $display(
        "dmg_encoder_tb M=%0d: %0d punctured frames, %0d at P below 4Q, %0d at P = 3Q, %0d back-to-back changes of masks",
        M, punct_frames, below_4q_frames, at_3q_frames, mask_switches);
    $display("dmg_encoder_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(200_000_000);
    $display("dmg_encoder_tb: watchdog expired after %0d frames", frames_checked);
    $display("dmg_encoder_tb M=%0d: %0d passed, %0d failed", M, passed, failed + 1);
    $finish;
  end

endmodule
