// =============================================================================
// dmg_reg_events.sv : event counters and interrupt status
// =============================================================================

module dmg_reg_events
  import dmg_pkg::*;
  import dmg_reg_pkg::*;
#(
    parameter type event_req_t  = dmg_reg_pkg::event_req_t,
    parameter type event_rsp_t  = dmg_reg_pkg::event_rsp_t,
    parameter type dec_status_t = dmg_pkg::dec_status_t,
    parameter type enc_status_t = dmg_pkg::enc_status_t,
    parameter type exit_stats_t = dmg_pkg::exit_stats_t,
    parameter bit  VARIANT_A    = 1'b1
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Access from the APB decode
    input  event_req_t event_req,
    output event_rsp_t event_rsp,

    // Event sources
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_status_t dec_status,
    input enc_status_t enc_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input exit_stats_t exit_stats,

    // Interrupt
    output logic irq
);

  // verilog_format: off
  localparam int unsigned INC_W        = CORR_W;
  localparam int unsigned COUNT_LOW_W  = 12;
  localparam int unsigned COUNT_HIGH_W = APB_DATA_W - COUNT_LOW_W;
  // verilog_format: on

  // An increment below half the low part cannot make carries in two clocks in
  // a row, so a held carry never meets a new one and the saturation check
  // reads the high part alone.
  if (INC_W >= COUNT_LOW_W) begin : g_check_low_width
    $error("counter increment of %0d bits needs a wider low part", INC_W);
  end

  if (SKIP_W > INC_W) begin : g_check_skip_width
    $error("skip count of %0d bits is wider than a counter increment", SKIP_W);
  end

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic  [   IRQ_W-1:0]            irq_status_q;
  logic  [   IRQ_W-1:0]            irq_enable_q;
  logic  [   IRQ_W-1:0]            irq_status_d;
  logic  [   IRQ_W-1:0]            irq_enable_d;
  logic  [   IRQ_W-1:0]            irq_event;
  logic  [   IRQ_W-1:0]            irq_clear;
  logic                            irq_q;

  logic  [COUNTERS-1:0][INC_W-1:0] increment;
  logic  [COUNTERS-1:0][INC_W-1:0] increment_q;
  word_t [COUNTERS-1:0]            count;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_REFUSED]    = event_req.refused;
    irq_event[IRQ_CADENCE]    = dec_status.cadence_err;
    irq_event[IRQ_RECON_DROP] = dec_status.recon_drop;
    irq_event[IRQ_UNSAT]      = exit_stats.valid && exit_stats.unsat_flag;
    irq_event[IRQ_ENC_ERR]    = VARIANT_A && ((enc_status.late_beats != '0) || enc_status.last_err);
    irq_event[IRQ_DEC_TAKE]   = dec_status.take;
  end

  always_comb begin
    irq_clear    = '0;
    irq_enable_d = irq_enable_q;
    if (event_req.irq_status_write) begin
      irq_clear = event_req.data[IRQ_W-1:0] & event_req.mask[IRQ_W-1:0];
    end
    if (event_req.irq_enable_write) begin
      irq_enable_d = (irq_enable_q & ~event_req.mask[IRQ_W-1:0]) |
                     (event_req.data[IRQ_W-1:0] & event_req.mask[IRQ_W-1:0]);
    end
    irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------
  always_comb begin
    increment = '0;
    if (exit_stats.valid) begin
      increment[CNT_POSITIONS] = INC_W'(1);
      increment[CNT_CORRECTED] = INC_W'(exit_stats.corrected);
      increment[CNT_UNSAT]     = INC_W'(exit_stats.unsat);
      increment[CNT_UNSAT_POS] = INC_W'(exit_stats.unsat_flag);
    end
    increment[CNT_CADENCE]    = INC_W'(dec_status.cadence_err);
    increment[CNT_RECON_DROP] = INC_W'(dec_status.recon_drop);
    increment[CNT_SKIP]       = INC_W'(dec_status.skipped);
    if (VARIANT_A) begin
      increment[CNT_ENC_LATE] = INC_W'(enc_status.late_beats);
      increment[CNT_ENC_LAST] = INC_W'(enc_status.last_err);
    end
  end

  // Events are registered first, so the counter adders start from flops and
  // every counter counts its event one clock later than it occurs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Only the low part adds in the clock of the increment. Its carry is held
  // for one clock and taken by the high part in the next, and the read
  // selects the high part plus one, kept in its own register, while a carry
  // is held. A read so sees the full sum in the clock after the add, and the
  // carry reaches two flops instead of the whole counter.
  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    logic [ COUNT_LOW_W-1:0] low_q;
    logic [   COUNT_LOW_W:0] low_sum;
    logic                    carry_q;
    logic [COUNT_HIGH_W-1:0] high_q;
    logic [COUNT_HIGH_W-1:0] high_next_q;
    logic                    high_full;
    logic                    full_q;
    logic                    clear;

    assign clear     = event_req.clear[k];
    assign low_sum   = {1'b0, low_q} + (COUNT_LOW_W + 1)'(increment_q[k]);
    assign high_full = &high_q;

    // A clearing write leaves the increment of its clock
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        low_q       <= '0;
        carry_q     <= 1'b0;
        high_q      <= '0;
        high_next_q <= COUNT_HIGH_W'(1);
        full_q      <= 1'b0;
      end else if (clear) begin
        low_q       <= COUNT_LOW_W'(increment_q[k]);
        carry_q     <= 1'b0;
        high_q      <= '0;
        high_next_q <= COUNT_HIGH_W'(1);
        full_q      <= 1'b0;
      end else begin
        low_q   <= low_sum[COUNT_LOW_W-1:0];
        carry_q <= low_sum[COUNT_LOW_W];
        full_q  <= full_q || (low_sum[COUNT_LOW_W] && high_full);
        if (carry_q) begin
          high_q      <= high_next_q;
          high_next_q <= high_next_q + COUNT_HIGH_W'(1);
        end
      end
    end

    assign count[k] = full_q ? '1 : {carry_q ? high_next_q : high_q, low_q};
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_comb begin
    event_rsp            = '0;
    event_rsp.count      = count;
    event_rsp.irq_status = irq_status_q;
    event_rsp.irq_enable = irq_enable_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

  a_irq_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  ))
  else $error("IRQ_STATUS lost an event of the clock before");

  a_clear_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {event_req.clear, event_req.irq_status_write, event_req.irq_enable_write}
  ))
  else $error("more than one event register written in one clock");

  // Skip counter

  // A count above R is representable only when R + 1 is no power of two
  if ((2 ** SKIP_W) - 1 > R) begin : g_check_skip_range
    a_skip_range :
    assert property (@(posedge clk) disable iff (!rst_n) dec_status.skipped <= SKIP_W'(R))
    else $error("%0d row blocks skipped in one issue step, R is %0d", dec_status.skipped, R);
  end

  a_skip_same_path :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> increment_q[CNT_SKIP] == INC_W'($past(
      dec_status.skipped
  )))
  else $error("skip count not registered with the cadence error");

  a_skip_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    !event_req.clear[CNT_SKIP] |=> count[CNT_SKIP] >= $past(
      count[CNT_SKIP]
  ))
  else $error("CNT_SKIP decreased without a clear");

  a_skip_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_req.clear[CNT_SKIP] |=> count[CNT_SKIP] == word_t'($past(
      increment_q[CNT_SKIP]
  )))
  else $error("CNT_SKIP after a clear is not the increment of its clock");

  a_skip_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count[CNT_SKIP] == '1) && !event_req.clear[CNT_SKIP] |=> count[CNT_SKIP] == '1)
  else $error("CNT_SKIP left saturation without a clear");

  for (genvar k = 0; k < COUNTERS; k++) begin : g_check_counter
    word_t                expected_count;
    word_t                expected_q;
    logic                 expected_valid_q;
    logic  [APB_DATA_W:0] full_sum;

    a_high_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      !g_counter[k].full_q |-> g_counter[k].high_next_q == g_counter[k].high_q + COUNT_HIGH_W'(1))
    else $error("counter %0d high part and its successor disagree", k);

    a_carry_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_counter[k].carry_q && !g_counter[k].clear |-> !g_counter[k].low_sum[COUNT_LOW_W])
    else $error("counter %0d made a carry while one is held", k);

    // Expected value, from the full 33-bit sum
    always_comb begin
      full_sum = {1'b0, count[k]} + (APB_DATA_W + 1)'(increment_q[k]);
      if (g_counter[k].clear) begin
        expected_count = APB_DATA_W'(increment_q[k]);
      end else if (full_sum[APB_DATA_W]) begin
        expected_count = '1;
      end else begin
        expected_count = full_sum[APB_DATA_W-1:0];
      end
    end

    // The expected value is registered here, because Verilator takes $past of
    // a variable of a generate loop from the wrong copy of the loop.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_valid_q <= 1'b0;
        expected_q       <= '0;
      end else begin
        expected_valid_q <= 1'b1;
        expected_q       <= expected_count;
      end
    end

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n) expected_valid_q |-> count[k] == expected_q)
    else $error("counter %0d holds %0h, expected %0h", k, count[k], expected_q);
  end
`endif

endmodule
