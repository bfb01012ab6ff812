// =============================================================================
// dmg_enc_formal_tb.sv : random information source for the encoder checks
// =============================================================================

module dmg_enc_formal_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int SET_W = 4;
  localparam int SET_I = 2;
  localparam int SET_P = 20;
  localparam int SET_L = 16;
  localparam int SET_T = 3;
  localparam int SET_Z = M / 2;
  localparam int RUN_CYCLES = 40000;
  localparam int RESET_CYCLE = 7000;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   enable;
  logic [        J_W-1:0] frame_j;
  logic                   frame_full;
  punct_set_t             frame_pm;
  logic                   s_info_tvalid;
  logic                   s_info_tready;
  logic [     INFO_W-1:0] s_info_tdata;
  logic                   s_info_tlast;
  logic                   track;
  logic [      POS_W-1:0] track_pos;
  logic [            1:0] track_beat;
  logic                   m_coded_tvalid;
  logic [    CODED_W-1:0] m_coded_tdata;
  logic [LINE_USER_W-1:0] m_coded_tuser;
  logic                   m_coded_tlast;

  dmg_enc_formal_core #(
      .SET_W(SET_W),
      .SET_I(SET_I),
      .SET_P(SET_P),
      .SET_L(SET_L),
      .SET_T   (SET_T),
      .SET_Z   (SET_Z),
      .SWITCH_J(1'b1),
      .SWITCH_Z(1'b1),
      .SWITCH_PM(1'b1)
  ) u_formal_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .frame_j       (frame_j),
      .frame_full    (frame_full),
      .frame_pm      (frame_pm),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .track         (track),
      .track_pos     (track_pos),
      .track_beat    (track_beat),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Information source
  // ---------------------------------------------------------------------------
  // Frames of either J end on time, early or late, and a few beats wait long
  // enough to miss the cutoff of their slot. A frame's J and Z are presented
  // from before its first beat until its last beat is accepted.
  typedef struct {
    logic [INFO_W-1:0] data;
    logic              last;
    int                gap;
  } beat_t;

  beat_t queue[$];
  beat_t current;
  logic  holding;
  logic  accepted_q;
  int    gap_left;
  int    early_frames;
  int    late_frames;
  int    punctured_frames;

  function automatic int draw_gap();
    int roll;
    roll = $urandom_range(999);
    if (roll < 10) begin
      return $urandom_range(500, 60);
    end else if (roll < 150) begin
      return $urandom_range(3, 1);
    end
    return 0;
  endfunction

  // Masks of a frame, none of them in half the frames, and every phase
  // left with one sent parity beat of its 2Q at least
  function automatic punct_set_t draw_masks(int quarters);
    punct_set_t masks;
    punct_t     parity;

    masks  = '0;
    parity = punct_t'((1 << (2 * quarters)) - 1);
    if ($urandom_range(1) == 1) begin
      for (int q = 0; q < PHASES; q++) begin
        masks[q] = punct_t'($urandom);
        if ((masks[q] & parity) == parity) begin
          masks[q][$urandom_range(2 * quarters - 1)] = 1'b0;
        end
      end
      punctured_frames++;
    end
    return masks;
  endfunction

  function automatic void queue_frame();
    int mode;
    int count;
    int extra;
    int info_beats;

    frame_j    = ($urandom_range(1) == 1) ? J_W'(J_MIN) : J_W'(J_MAX);
    frame_full = ($urandom_range(1) == 1);
    frame_pm   = draw_masks(frame_full ? QUARTERS : 4 * SET_Z / M);
    info_beats = (SET_L - int'(frame_j) + 1) * (frame_full ? HD_BEATS : 4 * SET_Z / M);
    mode       = $urandom_range(9);
    count      = info_beats;
    extra = 0;
    if (mode < 2) begin
      count = $urandom_range(info_beats - 1, 1);
      early_frames++;
    end else if (mode < 4) begin
      extra = $urandom_range(6, 1);
      late_frames++;
    end
    for (int n = 0; n < count + extra; n++) begin
      beat_t beat;
      beat.data = INFO_W'($urandom);
      beat.last = (n == count + extra - 1) && ((extra != 0) || (n == count - 1));
      beat.gap  = draw_gap();
      queue.push_back(beat);
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= s_info_tvalid && s_info_tready;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      queue.delete();
      holding       = 1'b0;
      gap_left      = 0;
      s_info_tvalid = 1'b0;
      s_info_tlast  = 1'b0;
      s_info_tdata  = '0;
    end else begin
      if (accepted_q) begin
        holding = 1'b0;
      end
      if (!holding) begin
        if (queue.size() == 0) begin
          queue_frame();
        end
        current  = queue.pop_front();
        gap_left = current.gap;
        holding  = 1'b1;
      end
      if (gap_left > 0) begin
        gap_left--;
        s_info_tvalid = 1'b0;
        s_info_tlast  = 1'b0;
        s_info_tdata  = '0;
      end else begin
        s_info_tvalid = 1'b1;
        s_info_tlast  = current.last;
        s_info_tdata  = current.data;
      end
    end

    track      = $urandom_range(1);
    track_pos  = POS_W'($urandom_range(SET_L - 2));
    track_beat = 2'($urandom_range(3));
  end

  // ---------------------------------------------------------------------------
  // Counts of the checks
  // ---------------------------------------------------------------------------
  int checked = 0;
  int checked_late = 0;
  int checked_filled = 0;
  int frames = 0;
  int frames_j3 = 0;
  int frames_j4 = 0;
  int frames_full = 0;
  int frames_part = 0;

  always @(posedge clk) begin
    if (rst_n && u_formal_core.u_encoder_props.check) begin
      checked <= checked + 1;
      if (u_formal_core.u_encoder_props.filled_q) begin
        checked_filled <= checked_filled + 1;
      end else if (!u_formal_core.u_encoder_props.on_time) begin
        checked_late <= checked_late + 1;
      end
    end
    if (rst_n && m_coded_tvalid && m_coded_tuser[USER_SOF]) begin
      frames <= frames + 1;
      if (u_formal_core.u_encoder_props.frame_j_q[u_formal_core.u_encoder_props.out_frame_q] ==
          J_W'(J_MIN)) begin
        frames_j3 <= frames_j3 + 1;
      end else begin
        frames_j4 <= frames_j4 + 1;
      end
      if (u_formal_core.u_encoder_props.out_quarter == last_quarter(Z_W'(M))) begin
        frames_full <= frames_full + 1;
      end else begin
        frames_part <= frames_part + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic check_seen(input string what, input int seen);
    if (seen > 0) begin
      passed++;
    end else begin
      failed++;
      $display("dmg_enc_formal_tb: no %s", what);
    end
  endtask

  initial begin
    passed         = 0;
    failed         = 0;
    early_frames   = 0;
    late_frames    = 0;
    punctured_frames = 0;
    rst_n          = 1'b0;
    enable         = 1'b1;
    frame_j        = J_W'(J_MAX);
    frame_full     = 1'b1;
    frame_pm       = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Enable dropped now and then, reset once in mid-traffic
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(299) == 0) begin
        enable = !enable;
      end else if (!enable && ($urandom_range(19) == 0)) begin
        enable = 1'b1;
      end
      if (cycle == RESET_CYCLE) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    $display("dmg_enc_formal_tb: %0d frames sent (%0d at J = 3, %0d at J = 4), %0d places checked, %0d late, %0d zero filled",
             frames, frames_j3, frames_j4, checked, checked_late, checked_filled);
    $display("dmg_enc_formal_tb: %0d frames ended early, %0d ended late", early_frames,
             late_frames);
    $display("dmg_enc_formal_tb: %0d frames at Z = M, %0d at Z = %0d", frames_full, frames_part,
             SET_Z);
    $display("dmg_enc_formal_tb: %0d frames queued with masks", punctured_frames);
    check_seen("coded frame", frames);
    check_seen("coded frame at J = 3", frames_j3);
    check_seen("coded frame at J = 4", frames_j4);
    check_seen("coded frame at Z = M", frames_full);
    check_seen("coded frame below M", frames_part);
    check_seen("place checked", checked);
    check_seen("late beat checked", checked_late);
    check_seen("zero filled place checked", checked_filled);
    check_seen("frame ended early", early_frames);
    check_seen("frame ended late", late_frames);
    check_seen("frame queued with masks", punctured_frames);
    $display("dmg_enc_formal_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
