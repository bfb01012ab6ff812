// =============================================================================
// dmg_qsn_network.sv : QSN shift networks and merge for given amounts
// =============================================================================

module dmg_qsn_network #(
    parameter  int unsigned LANES   = dmg_pkg::M,
    parameter  int unsigned LANE_W  = dmg_pkg::POST_W,
    parameter  int unsigned COPIES  = 1,
    localparam int unsigned SHIFT_W = $clog2(LANES),
    localparam int unsigned SIZE_W  = SHIFT_W + 1
) (
    input  logic [COPIES-1:0][SHIFT_W-1:0] up,
    input  logic [COPIES-1:0][SHIFT_W-1:0] down,
    input  logic [COPIES-1:0][ SIZE_W-1:0] split,
    input  logic [ LANES-1:0][ LANE_W-1:0] data_in,
    output logic [ LANES-1:0][ LANE_W-1:0] data_out
);

  // Each copy of the amounts steers one run of lanes
  localparam int unsigned COPY_LANES = LANES / COPIES;

  typedef logic [LANES-1:0][LANE_W-1:0] column_t;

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
  // Lanes below the split take the upper network. Lanes at and above Z take
  // the lower one, and their value is not used.
  for (genvar r = 0; r < LANES; r++) begin : g_merge
    localparam int unsigned COPY = r / COPY_LANES;

    assign data_out[r] = (SIZE_W'(r) < split[COPY]) ? g_stage[SHIFT_W-1].upper_result[r] :
                                                       g_stage[SHIFT_W-1].lower_result[r];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((LANES < 4) || (LANES != (1 << SHIFT_W))) begin : g_lanes_check
    $error("dmg_qsn_network: LANES = %0d is not a power of two of 4 or more", LANES);
  end

  if ((COPIES < 1) || (LANES % COPIES != 0)) begin : g_copies_check
    $error("dmg_qsn_network: %0d copies do not divide %0d lanes", COPIES, LANES);
  end

endmodule
