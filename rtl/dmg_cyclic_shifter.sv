// =============================================================================
// dmg_cyclic_shifter.sv : barrel rotation of one circulant column
// =============================================================================

module dmg_cyclic_shifter #(
    parameter  int unsigned LANES   = dmg_pkg::M,
    parameter  int unsigned LANE_W  = dmg_pkg::POST_W,
    parameter  bit          INVERSE = 1'b0,
    parameter  int unsigned COPIES  = 1,
    localparam int unsigned SHIFT_W = $clog2(LANES)
) (
    input  logic [COPIES-1:0][SHIFT_W-1:0] shift,
    input  logic [ LANES-1:0][ LANE_W-1:0] data_in,
    output logic [ LANES-1:0][ LANE_W-1:0] data_out
);

  // Each copy of the shift amount steers one run of lanes
  localparam int unsigned COPY_LANES = LANES / COPIES;

  typedef logic [LANES-1:0][LANE_W-1:0] column_t;

  // ---------------------------------------------------------------------------
  // Rotation stages
  // ---------------------------------------------------------------------------
  // Forward: data_out[r] = data_in[(r + shift) mod LANES].
  // Inverse: data_out[(r + shift) mod LANES] = data_in[r].
  for (genvar s = 0; s < SHIFT_W; s++) begin : g_stage
    localparam int unsigned STEP = 2 ** s;

    column_t source;
    column_t rotated;
    column_t result;

    if (s == 0) begin : g_first
      assign source = data_in;
    end else begin : g_next
      assign source = g_stage[s-1].result;
    end

    if (INVERSE) begin : g_inverse
      assign rotated = {source[LANES-STEP-1:0], source[LANES-1:LANES-STEP]};
    end else begin : g_forward
      assign rotated = {source[STEP-1:0], source[LANES-1:STEP]};
    end

    for (genvar r = 0; r < LANES; r++) begin : g_lane
      assign result[r] = shift[r/COPY_LANES][s] ? rotated[r] : source[r];
    end
  end

  assign data_out = g_stage[SHIFT_W-1].result;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((LANES < 2) || (LANES != (1 << SHIFT_W))) begin : g_lanes_check
    $error("dmg_cyclic_shifter: LANES = %0d is not a power of two", LANES);
  end

  if ((COPIES < 1) || (LANES % COPIES != 0)) begin : g_copies_check
    $error("dmg_cyclic_shifter: %0d shift copies do not divide %0d lanes", COPIES, LANES);
  end

`ifndef SYNTHESIS
  logic [SHIFT_W-1:0] lane_zero_source;
  logic               copies_equal;

  assign lane_zero_source = INVERSE ? SHIFT_W'(0) - shift[0] : shift[0];

  // Copies that differ make no rotation, as in idle cycles after a random
  // start. The row processor checks that they agree in valid stages.
  always_comb begin
    copies_equal = 1'b1;
    for (int n = 1; n < COPIES; n++) begin
      if (shift[n] != shift[0]) begin
        copies_equal = 1'b0;
      end
    end
  end

  always_comb begin
    a_lane_zero :
    assert final ($isunknown(shift) || !copies_equal || (data_out[0] === data_in[lane_zero_source]))
    else $error("shifter lane 0 does not hold lane %0d", lane_zero_source);
  end
`endif

endmodule
