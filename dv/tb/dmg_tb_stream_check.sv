// =============================================================================
// dmg_tb_stream_check.sv : decoder output stream protocol assertions
// =============================================================================

`timescale 1ns / 1ps

module dmg_tb_stream_check #(
  parameter int BEATS      = 16,
  parameter int TAIL_BEATS = 8
) (
  input logic       clk,
  input logic       rst_n,
  input logic       tvalid,
  input logic [3:0] tuser,
  input logic       tlast,
  input logic       irq,
  input logic [2:0] quarters,
  input logic [4:0] beats
);

  // ---------------------------------------------------------------------------
  // Position tracking
  // ---------------------------------------------------------------------------
  localparam int LEAST_TAILS = 2;
  localparam int MOST_TAILS  = 3;

  int         beat;
  int         length;
  int         tails;
  logic [3:0] held_user;
  logic       expect_sof;
  int         failures;

  // BEATS and TAIL_BEATS hold at Z = M without puncturing and scale with the
  // quarters of the position. An unconnected or unknown quarters input means
  // Z = M. A known beats input gives the length of a punctured position.
  wire  [2:0]  q = (^quarters === 1'bx || quarters == 0 || quarters > 4) ? 3'd4 : quarters;
  wire         known_beats = ^beats !== 1'bx && beats != 0;
  wire  first      = tvalid && beat == 0;
  wire  [31:0] scaled_length = tuser[1] ? TAIL_BEATS * q / 4 : BEATS * q / 4;
  wire  [31:0] beat_length = first ? (known_beats ? 32'(beats) : scaled_length) : length;
  wire  final_beat = tvalid && beat + 1 == beat_length;
  wire  tail_now   = first ? tuser[1] : held_user[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat       <= 0;
      length     <= BEATS;
      tails      <= 0;
      held_user  <= '0;
      expect_sof <= 1'b1;
    end else if (tvalid) begin
      if (first) begin
        held_user <= tuser;
        length    <= beat_length;
      end
      if (final_beat) begin
        beat       <= 0;
        tails      <= tlast ? 0 : (tuser[1] ? tails + 1 : 0);
        expect_sof <= tlast;
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Beats of a position come in consecutive cycles
  a_contiguous: assert property (@(posedge clk) disable iff (!rst_n) beat != 0 |-> tvalid)
    else begin failures++; $error("output position broken off after %0d beats", beat); end

  // TAIL, UNSAT and CADENCE hold over the position
  a_user_stable: assert property (@(posedge clk) disable iff (!rst_n)
                                  tvalid && beat != 0 |-> tuser[3:1] == held_user[3:1])
    else begin failures++; $error("TUSER %4b changed within a position from %4b", tuser, held_user); end

  // SOF on the first beat of a frame's first position only
  a_sof_beat: assert property (@(posedge clk) disable iff (!rst_n) tvalid && tuser[0] |-> first && !tuser[1])
    else begin failures++; $error("SOF on beat %0d or on a tail position", beat); end

  a_sof_frame: assert property (@(posedge clk) disable iff (!rst_n) first |-> tuser[0] == expect_sof)
    else begin failures++; $error("SOF %0b on a position whose frame start is %0b", tuser[0], expect_sof); end

  // A frame ends with J-1 tail positions, two or three, and TLAST on the last
  // beat of the last. J is not seen here, so the latency checker and the
  // model check which of the two counts is due.
  a_tails: assert property (@(posedge clk) disable iff (!rst_n) first && tails != 0 |-> tuser[1])
    else begin failures++; $error("a frame ends after %0d tail positions", tails); end

  a_tail_count: assert property (@(posedge clk) disable iff (!rst_n) first && tuser[1] |-> tails < MOST_TAILS)
    else begin failures++; $error("tail position after %0d tails", tails); end

  a_tlast: assert property (@(posedge clk) disable iff (!rst_n)
                            tvalid && tlast |-> final_beat && tail_now && tails >= LEAST_TAILS - 1)
    else begin failures++; $error("TLAST on beat %0d after %0d tails", beat, tails); end

  // Quiet in reset and in the first cycle after it
  a_reset_quiet: assert property (@(posedge clk) !rst_n |-> !tvalid && !irq)
    else begin failures++; $error("output valid or irq high in reset"); end

  a_release_quiet: assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !tvalid)
    else begin failures++; $error("output valid in the first cycle after reset"); end

endmodule
