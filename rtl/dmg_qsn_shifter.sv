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

  // Each copy of the shift and size steers one run of lanes
  localparam int unsigned COPY_LANES = LANES / COPIES;
  localparam int unsigned SIZE_W     = SHIFT_W + 1;
  localparam int unsigned QUARTER    = LANES / 4;

  typedef logic [LANES-1:0][LANE_W-1:0] column_t;
  typedef logic [SIZE_W-1:0] size_t;

  // ---------------------------------------------------------------------------
  // Amounts
  // ---------------------------------------------------------------------------
  // Output lane r < Z takes input lane r + up while r < split, and input lane
  // r - split otherwise, with up + split = Z. Forward rotation moves up by the
  // shift, inverse rotation moves split by it.
  logic [COPIES-1:0][SHIFT_W-1:0] up;
  logic [COPIES-1:0][SHIFT_W-1:0] down;
  size_t [COPIES-1:0] split;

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

  // ---------------------------------------------------------------------------
  // Shift networks
  // ---------------------------------------------------------------------------
  // upper[r] = data_in[r + up], lower[r] = data_in[r - down], zero filled
  for (genvar s = 0; s < SHIFT_W; s++) begin : g_stage
    localparam int unsigned STEP = 2 ** s;

    column_t upper_source;
    column_t lower_source;
    column_t upper_result;
    column_t lower_result;

    if (s == 0) begin : g_first
      assign upper_source = data_in;
      assign lower_source = data_in;
    end else begin : g_next
      assign upper_source = g_stage[s-1].upper_result;
      assign lower_source = g_stage[s-1].lower_result;
    end

    for (genvar r = 0; r < LANES; r++) begin : g_lane
      localparam int unsigned COPY = r / COPY_LANES;

      if (r + STEP < LANES) begin : g_upper_in
        assign upper_result[r] = up[COPY][s] ? upper_source[r+STEP] : upper_source[r];
      end else begin : g_upper_fill
        assign upper_result[r] = up[COPY][s] ? '0 : upper_source[r];
      end

      if (r >= STEP) begin : g_lower_in
        assign lower_result[r] = down[COPY][s] ? lower_source[r-STEP] : lower_source[r];
      end else begin : g_lower_fill
        assign lower_result[r] = down[COPY][s] ? '0 : lower_source[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // Lanes at and above Z take the lower network, and their value is not used
  for (genvar r = 0; r < LANES; r++) begin : g_merge
    localparam int unsigned COPY = r / COPY_LANES;

    assign data_out[r] = (SIZE_W'(r) < split[COPY]) ? g_stage[SHIFT_W-1].upper_result[r] :
                                                       g_stage[SHIFT_W-1].lower_result[r];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((LANES < 4) || (LANES != (1 << SHIFT_W))) begin : g_lanes_check
    $error("dmg_qsn_shifter: LANES = %0d is not a power of two of 4 or more", LANES);
  end

  if ((COPIES < 1) || (LANES % COPIES != 0)) begin : g_copies_check
    $error("dmg_qsn_shifter: %0d copies do not divide %0d lanes", COPIES, LANES);
  end

`ifndef SYNTHESIS
  size_t              size_zero;
  logic [SHIFT_W-1:0] lane_zero_source;
  logic               copies_equal;

  assign size_zero = SIZE_W'({quarter[0], {(SHIFT_W - QUARTER_W) {1'b0}}}) + SIZE_W'(QUARTER);
  assign lane_zero_source = (INVERSE && (shift[0] != '0)) ? SHIFT_W'(size_zero - SIZE_W'(shift[0])) :
                                                            INVERSE ? '0 : shift[0];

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
    ) || !copies_equal || (SIZE_W'(shift[0]) >= size_zero) || (data_out[0] === data_in[lane_zero_source]))
    else $error("shifter lane 0 does not hold lane %0d", lane_zero_source);
  end
`endif

endmodule
