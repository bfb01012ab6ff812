// =============================================================================
// dmg_qsn_shifter.sv : QSN rotation of one circulant column of size Z
// =============================================================================

module dmg_qsn_shifter #(
    parameter  int unsigned LANES     = dmg_pkg::M,
    parameter  int unsigned LANE_W    = dmg_pkg::POST_W,
    parameter  bit          INVERSE   = 1'b0,
    parameter  int unsigned COPIES    = 1,
    localparam int unsigned SHIFT_W   = $clog2(LANES),
    localparam int unsigned QUARTER_W = 2
) (
    input  logic [COPIES-1:0][  SHIFT_W-1:0] shift,
    input  logic [COPIES-1:0][QUARTER_W-1:0] quarter,
    input  logic [ LANES-1:0][   LANE_W-1:0] data_in,
    output logic [ LANES-1:0][   LANE_W-1:0] data_out
);

  localparam int unsigned SIZE_W = SHIFT_W + 1;
  localparam int unsigned QUARTER = LANES / 4;

  typedef logic [SIZE_W-1:0] size_t;

  // ---------------------------------------------------------------------------
  // Amounts
  // ---------------------------------------------------------------------------
  // Output lane r < Z takes input lane r + up while r < split, and input lane
  // r - down otherwise, with up + split = Z and down = split. Forward rotation
  // moves up by the shift, inverse rotation moves split by it.
  logic  [COPIES-1:0][SHIFT_W-1:0] up;
  logic  [COPIES-1:0][SHIFT_W-1:0] down;
  size_t [COPIES-1:0]              split;

  for (genvar n = 0; n < COPIES; n++) begin : g_amount
    size_t size;
    size_t rest;

    assign size = SIZE_W'({quarter[n], {(SHIFT_W - QUARTER_W) {1'b0}}}) + SIZE_W'(QUARTER);
    assign rest = size - SIZE_W'(shift[n]);

    // An inverse shift of 0 moves up by Z, which wraps, but then no lane is
    // below the split and the upper network is not used.
    if (INVERSE) begin : g_inverse
      assign up[n]    = rest[SHIFT_W-1:0];
      assign down[n]  = shift[n];
      assign split[n] = SIZE_W'(shift[n]);
    end else begin : g_forward
      assign up[n]    = shift[n];
      assign down[n]  = rest[SHIFT_W-1:0];
      assign split[n] = rest;
    end
  end

  dmg_qsn_network #(
      .LANES (LANES),
      .LANE_W(LANE_W),
      .COPIES(COPIES)
  ) u_network (
      .up      (up),
      .down    (down),
      .split   (split),
      .data_in (data_in),
      .data_out(data_out)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  size_t               size_zero;
  logic  [SHIFT_W-1:0] lane_zero_source;
  logic                copies_equal;

  assign size_zero = SIZE_W'({quarter[0], {(SHIFT_W - QUARTER_W) {1'b0}}}) + SIZE_W'(QUARTER);
  assign lane_zero_source = !INVERSE ? shift[0] :
                            (shift[0] == '0) ? '0 : SHIFT_W'(size_zero - SIZE_W'(shift[0]));

  // Copies that differ make no rotation, as in idle cycles after a random
  // start, and a shift at or above Z is outside the code. The users check
  // both in their valid stages.
  always_comb begin
    copies_equal = 1'b1;
    for (int n = 1; n < COPIES; n++) begin
      if ((shift[n] != shift[0]) || (quarter[n] != quarter[0])) begin
        copies_equal = 1'b0;
      end
    end
  end

  always_comb begin
    a_lane_zero :
    assert final ($isunknown(
        {shift, quarter}
    ) || !copies_equal || (SIZE_W'(shift[0]) >= size_zero) ||
        (data_out[0] === data_in[lane_zero_source]))
    else $error("shifter lane 0 does not hold lane %0d", lane_zero_source);
  end
`endif

endmodule
