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
  word_t [COUNTERS-1:0]            count_q;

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
  // The low part adds the increment. The high part is incremented ahead from
  // its own flops and taken on a carry, so no carry ripples through all 32
  // bits. A clearing write leaves the increment of its clock.
  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    logic [   COUNT_LOW_W:0] low_sum;
    logic [COUNT_HIGH_W-1:0] high_next;
    logic                    high_full;
    logic                    clear;

    assign clear     = event_req.clear[k];
    assign low_sum   = {1'b0, count_q[k][COUNT_LOW_W-1:0]} + (COUNT_LOW_W + 1)'(increment_q[k]);
    assign high_next = count_q[k][APB_DATA_W-1:COUNT_LOW_W] + COUNT_HIGH_W'(1);
    assign high_full = &count_q[k][APB_DATA_W-1:COUNT_LOW_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[k] <= '0;
      end else if (clear) begin
        count_q[k] <= APB_DATA_W'(increment_q[k]);
      end else if (low_sum[COUNT_LOW_W] && high_full) begin
        count_q[k] <= '1;
      end else if (low_sum[COUNT_LOW_W]) begin
        count_q[k] <= {high_next, low_sum[COUNT_LOW_W-1:0]};
      end else begin
        count_q[k][COUNT_LOW_W-1:0] <= low_sum[COUNT_LOW_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_comb begin
    event_rsp            = '0;
    event_rsp.count      = count_q;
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

  for (genvar k = 0; k < COUNTERS; k++) begin : g_check_counter
    a_counter_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !event_req.clear[k] |=> count_q[k] >= $past(
        count_q[k]
    ))
    else $error("counter %0d wrapped from %0h to %0h", k, $past(count_q[k]), count_q[k]);
  end
`endif

endmodule
