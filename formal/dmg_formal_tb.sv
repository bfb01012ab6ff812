// =============================================================================
// dmg_formal_tb.sv : short line driver for the proof checks in simulation
// =============================================================================

module dmg_formal_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;

  // The largest window of two row processors holds three frames of L = 16.
  // One processor needs three passes for a skip, two processors W = 16.
  localparam int SET_W = (R == 1) ? 4 : 16;
  localparam int SET_I = (R == 1) ? 3 : 2;
  localparam int SET_P = 16;
  localparam int SET_L = 16;
  localparam int SET_T = 1;
  localparam int DRAIN_SLOTS = SET_W + 4;
  localparam int BEAT_W = $clog2(BEATS);

  // Channel value of every bit of a clean frame, the all-zero codeword
  localparam int CLEAN_LLR = 20;

  // ---------------------------------------------------------------------------
  // Device
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   enable;
  logic [        J_W-1:0] frame_j;
  logic                   frame_es;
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
      .frame_es  (frame_es),
      .frame_pm  ('0),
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
    bit codeword;            // the all-zero codeword instead of random values
    bit es;                  // ES of the set that the frame takes
  } faults_t;

  localparam faults_t CLEAN = '{
      drop_position: -1,
      drop_beat: 0,
      stray_sof_position: -1,
      codeword: 1'b0,
      es: 1'b0
  };

  task automatic idle_cycles(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      line_valid = 1'b0;
      line_user  = '0;
      line_last  = 1'b0;
    end
  endtask

  // The frame's J and ES are pending from its start of frame to the next frame
  task automatic send_frame(input int j, input faults_t faults);
    for (int position = 0; position < SET_L; position++) begin
      for (int cycle = 0; cycle < SET_P; cycle++) begin
        logic tail;

        tail = position >= SET_L - j + 1;
        @(negedge clk);
        frame_j = J_W'(j);
        frame_es = faults.es;
        line_valid = (cycle < BEATS) && (!tail || (cycle >= TAIL_BEAT)) &&
                     !((position == faults.drop_position) && (cycle == faults.drop_beat));
        line_user = '0;
        line_last = line_valid && (position == SET_L - 1) && (cycle == BEATS - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          line_data[lane*LLR_W+:LLR_W] = faults.codeword ? LLR_W'(CLEAN_LLR) :
              LLR_W'($urandom_range(63));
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
  int                skips;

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

  // Row blocks skipped, from the status that feeds CNT_SKIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skips <= 0;
    end else begin
      skips <= skips + int'(u_formal_core.status.skipped);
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

  task automatic check_some(input string what, input int seen);
    if (seen > 0) begin
      passed++;
    end else begin
      failed++;
      $display("dmg_formal_tb: no %s", what);
    end
  endtask

  initial begin
    faults_t faults;
    int      skips_before;

    passed     = 0;
    failed     = 0;
    rst_n      = 1'b0;
    enable     = 1'b1;
    frame_j    = J_W'(J_MAX);
    frame_es   = 1'b0;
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
    faults = CLEAN;
    faults.drop_position = 5;
    faults.drop_beat = 3;
    faults.stray_sof_position = 7;
    send_frame(3, faults);
    idle_cycles(DRAIN_SLOTS * SET_P);

    // Ignored while DEC_EN is 0, then taken
    enable = 1'b0;
    send_frame(4, CLEAN);
    enable = 1'b1;
    idle_cycles(11);
    send_frame(3, CLEAN);
    idle_cycles(DRAIN_SLOTS * SET_P);
    check("skips with ES = 0", skips, 0);

    // The codeword alone, clean passes without early stopping
    faults = CLEAN;
    faults.codeword = 1'b1;
    send_frame(4, faults);
    idle_cycles(DRAIN_SLOTS * SET_P);
    check("skips of a clean frame with ES = 0", skips, 0);

    // The codeword with early stopping, then a random frame and the
    // codeword without it, back to back, so the window mixes both ES
    faults.es = 1'b1;
    send_frame(4, faults);
    idle_cycles(DRAIN_SLOTS * SET_P);
    check_some("skips of a clean frame with ES = 1", skips);
    skips_before = skips;
    send_frame(3, faults);
    faults.codeword = 1'b0;
    send_frame(4, faults);
    faults.codeword = 1'b1;
    faults.es = 1'b0;
    send_frame(3, faults);
    idle_cycles(DRAIN_SLOTS * SET_P);
    check_some("skips with both ES in the window", skips - skips_before);

    check("positions emitted", positions, 9 * SET_L);
    check("frames emitted", frames, 9);
    check("TLAST beats", lasts, 9);
    check("tail positions", tails_seen, 2 + 3 + 2 + 2 + 3 + 3 + 2 + 3 + 2);
    $display("dmg_formal_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
