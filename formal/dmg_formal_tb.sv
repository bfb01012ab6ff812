// =============================================================================
// dmg_formal_tb.sv : short line driver for the proof checks in simulation
// =============================================================================

module dmg_formal_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;

  // The largest window of two row processors holds three frames of L = 16
  localparam int SET_W = (R == 1) ? 4 : 16;
  localparam int SET_I = 2;
  localparam int SET_P = 16;
  localparam int SET_L = 16;
  localparam int SET_T = 1;
  localparam int DRAIN_SLOTS = SET_W + 4;
  localparam int BEAT_W = $clog2(BEATS);

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   enable;
  logic [        J_W-1:0] frame_j;
  logic                   line_valid;
  logic [     LINE_W-1:0] line_data;
  logic [LINE_USER_W-1:0] line_user;
  logic                   line_last;
  logic                   m_tvalid;
  logic [ OUT_USER_W-1:0] m_tuser;
  logic                   m_tlast;

  dmg_formal_core #(
      .EXIT_ORDER(1'b1),
      .WRITEBACK (1'b1),
      .SET_W     (SET_W),
      .SET_I     (SET_I),
      .SET_P     (SET_P),
      .SET_L     (SET_L),
      .SET_T     (SET_T),
      .SWITCH_J  (1'b1)
  ) u_formal_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .frame_j   (frame_j),
      .line_valid(line_valid),
      .line_data (line_data),
      .line_user (line_user),
      .line_last (line_last),
      .m_tvalid  (m_tvalid),
      .m_tuser   (m_tuser),
      .m_tlast   (m_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Line driver
  // ---------------------------------------------------------------------------
  typedef struct {
    int drop_position;       // position with a missing beat, or -1
    int drop_beat;
    int stray_sof_position;  // position whose beat 0 also carries a start of frame
  } faults_t;

  localparam faults_t CLEAN = '{drop_position: -1, drop_beat: 0, stray_sof_position: -1};

  task automatic idle_cycles(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      line_valid = 1'b0;
      line_user  = '0;
      line_last  = 1'b0;
    end
  endtask

  // The frame's J is pending from its start of frame to the next frame
  task automatic send_frame(input int j, input faults_t faults);
    for (int position = 0; position < SET_L; position++) begin
      for (int cycle = 0; cycle < SET_P; cycle++) begin
        logic tail;

        tail = position >= SET_L - j + 1;
        @(negedge clk);
        frame_j = J_W'(j);
        line_valid = (cycle < BEATS) && (!tail || (cycle >= TAIL_BEAT)) &&
                     !((position == faults.drop_position) && (cycle == faults.drop_beat));
        line_user = '0;
        line_last = line_valid && (position == SET_L - 1) && (cycle == BEATS - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          line_data[lane*LLR_W+:LLR_W] = LLR_W'($urandom_range(63));
        end
        line_user[USER_SOF] = line_valid && (cycle == 0) &&
                              ((position == 0) || (position == faults.stray_sof_position));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] out_beat_q;
  int                positions;
  int                frames;
  int                lasts;
  int                tails_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
      positions  <= 0;
      frames     <= 0;
      lasts      <= 0;
      tails_seen <= 0;
    end else if (m_tvalid) begin
      if (out_beat_q == '0) begin
        positions <= positions + 1;
        if (m_tuser[OUT_TAIL]) begin
          tails_seen <= tails_seen + 1;
        end
      end
      if (m_tuser[OUT_SOF]) begin
        frames <= frames + 1;
      end
      if (m_tlast) begin
        lasts <= lasts + 1;
      end
      if (out_beat_q == BEAT_W'(m_tuser[OUT_TAIL] ? BEATS - TAIL_BEAT - 1 : BEATS - 1)) begin
        out_beat_q <= '0;
      end else begin
        out_beat_q <= out_beat_q + BEAT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic check(input string what, input int seen, input int expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      $display("dmg_formal_tb: %s %0d, %0d expected", what, seen, expected);
    end
  endtask

  initial begin
    faults_t faults;

    passed     = 0;
    failed     = 0;
    rst_n      = 1'b0;
    enable     = 1'b1;
    frame_j    = J_W'(J_MAX);
    line_valid = 1'b0;
    line_data  = '0;
    line_user  = '0;
    line_last  = 1'b0;
    idle_cycles(5);
    rst_n = 1'b1;
    idle_cycles(7);

    // Two frames back to back, J = 3 then J = 4
    send_frame(3, CLEAN);
    send_frame(4, CLEAN);
    idle_cycles((SET_W - 1) * SET_P + 5);

    // Missing beat and a start of frame inside the frame. The frame's own
    // start comes off the grid while the decoder drains, and the one at
    // position 7 finds it idle, at every W.
    faults = '{drop_position: 5, drop_beat: 3, stray_sof_position: 7};
    send_frame(3, faults);
    idle_cycles(DRAIN_SLOTS * SET_P);

    // Ignored while DEC_EN is 0, then taken
    enable = 1'b0;
    send_frame(4, CLEAN);
    enable = 1'b1;
    idle_cycles(11);
    send_frame(3, CLEAN);
    idle_cycles(DRAIN_SLOTS * SET_P);

    check("positions emitted", positions, 4 * SET_L);
    check("frames emitted", frames, 4);
    check("TLAST beats", lasts, 4);
    check("tail positions", tails_seen, 2 + 3 + 2 + 2);
    $display("dmg_formal_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
