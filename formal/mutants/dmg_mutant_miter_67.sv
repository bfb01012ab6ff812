// =============================================================================
// dmg_mutant_miter_67.sv : QSN network against its mutant 67, outputs equal
// =============================================================================

module dmg_mutant_miter_67
  import dmg_pkg::*;
#(
    parameter int unsigned LANE_W = 2
) (
    input shift_t   shift,
    input quarter_t quarter,
    input logic     inverse,

    input qsn_amount_t free_amount,

    input logic [M-1:0][LANE_W-1:0] data_in
);

  localparam int unsigned SIZE_W = SHIFT_W + 1;

  // Amounts as every user makes them, or free ones to show the difference
  qsn_amount_t amount;

`ifdef MITER_FREE_AMOUNTS
  assign amount = free_amount;
`else
  assign amount = qsn_amount(shift, quarter, inverse);
`endif

  // One copy and two copies of the amounts
  for (genvar v = 0; v < 2; v++) begin : g_copies
    localparam int unsigned COPIES = v + 1;

    logic [COPIES-1:0][SHIFT_W-1:0] up;
    logic [COPIES-1:0][SHIFT_W-1:0] down;
    logic [COPIES-1:0][ SIZE_W-1:0] split;

    logic [M-1:0][LANE_W-1:0] gold_data_out;
    logic [M-1:0][LANE_W-1:0] mut_data_out;

    for (genvar n = 0; n < COPIES; n++) begin : g_copy
      assign up[n]    = amount.up;
      assign down[n]  = amount.down;
      assign split[n] = SIZE_W'(amount.split);
    end

    dmg_qsn_network #(
        .LANES (M),
        .LANE_W(LANE_W),
        .COPIES(COPIES)
    ) u_gold (
        .up      (up),
        .down    (down),
        .split   (split),
        .data_in (data_in),
        .data_out(gold_data_out)
    );

    dmg_qsn_network_mut #(
        .LANES (M),
        .LANE_W(LANE_W),
        .COPIES(COPIES)
    ) u_mut (
        .up      (up),
        .down    (down),
        .split   (split),
        .data_in (data_in),
        .data_out(mut_data_out)
    );

    // Every output lane equal, those at and above Z too
    always_comb begin
      a_data_out : assert (gold_data_out == mut_data_out);
    end
  end

endmodule
