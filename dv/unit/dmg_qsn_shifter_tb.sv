// =============================================================================
// dmg_qsn_shifter_tb.sv : QSN rotations at every circulant size
// =============================================================================

module dmg_qsn_shifter_tb;
  import dmg_pkg::*;

  // The build's M is run exhaustively when it is small, and a second set of
  // shifters at the shipped M = 256 takes random draws in every build, because
  // the regression builds the unit benches at M = 32 and 8 only.
  localparam int unsigned SHIPPED_M     = 256;
  localparam int unsigned EXHAUSTIVE_M  = 32;
  localparam int unsigned SIZES         = (M == SHIPPED_M) ? 1 : 2;
  localparam int unsigned DRAWS         = 3000;
  localparam int unsigned PATTERNS      = 3;
  localparam int unsigned PRINT_LIMIT   = 10;
  localparam int unsigned SEED          = 32'h2545_f491;
  localparam int unsigned ROW_COPY_LANES = 16;

  // ---------------------------------------------------------------------------
  // Tally
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned expected_checks = 0;
  bit [SIZES-1:0] done = '0;

  function automatic void tally(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= PRINT_LIMIT) begin
        $display("MISMATCH %s", what);
      end
    end
  endfunction

  // Reference rotation, independent of the shifter's network. Lane r of the
  // forward output reads lane (r + s) mod Z, and lane r of the inverse input
  // lands on lane (r + s) mod Z.
  function automatic int unsigned source_lane(input int unsigned r, input int unsigned s,
                                              input int unsigned z, input bit inverse);
    int unsigned moved;
    moved = r + s;
    if (moved >= z) begin
      moved -= z;
    end
    if (!inverse) begin
      return moved;
    end
    moved = (r >= s) ? r - s : r + z - s;
    return moved;
  endfunction

  // ---------------------------------------------------------------------------
  // One build of the shifters per lane count
  // ---------------------------------------------------------------------------
  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned LANES_S   = (size == 0) ? M : SHIPPED_M;
    localparam int unsigned COPIES_S  = (LANES_S >= ROW_COPY_LANES) ? LANES_S / ROW_COPY_LANES : 1;
    localparam int unsigned SHIFT_W_S = $clog2(LANES_S);
    localparam bit          RANDOM_S  = (LANES_S > EXHAUSTIVE_M);

    typedef logic [LANES_S-1:0][POST_W-1:0]  post_lanes_t;
    typedef logic [LANES_S-1:0][DELTA_W-1:0] delta_lanes_t;
    typedef logic [COPIES_S-1:0][SHIFT_W_S-1:0] shift_copies_t;
    typedef logic [COPIES_S-1:0][1:0] quarter_copies_t;

    shift_copies_t   shift;
    quarter_copies_t quarter;
    post_lanes_t     post_in;
    post_lanes_t     post_forward;
    post_lanes_t     post_inverse;
    delta_lanes_t    delta_in;
    delta_lanes_t    delta_forward;
    delta_lanes_t    delta_inverse;

    // Devices
    dmg_qsn_shifter #(
        .LANES  (LANES_S),
        .LANE_W (POST_W),
        .INVERSE(1'b0),
        .COPIES (COPIES_S)
    ) u_post_forward (
        .shift   (shift),
        .quarter (quarter),
        .data_in (post_in),
        .data_out(post_forward)
    );

    dmg_qsn_shifter #(
        .LANES  (LANES_S),
        .LANE_W (POST_W),
        .INVERSE(1'b1),
        .COPIES (COPIES_S)
    ) u_post_inverse (
        .shift   (shift),
        .quarter (quarter),
        .data_in (post_in),
        .data_out(post_inverse)
    );

    dmg_qsn_shifter #(
        .LANES  (LANES_S),
        .LANE_W (DELTA_W),
        .INVERSE(1'b0),
        .COPIES (COPIES_S)
    ) u_delta_forward (
        .shift   (shift),
        .quarter (quarter),
        .data_in (delta_in),
        .data_out(delta_forward)
    );

    dmg_qsn_shifter #(
        .LANES  (LANES_S),
        .LANE_W (DELTA_W),
        .INVERSE(1'b1),
        .COPIES (COPIES_S)
    ) u_delta_inverse (
        .shift   (shift),
        .quarter (quarter),
        .data_in (delta_in),
        .data_out(delta_inverse)
    );

    // Stimulus
    int unsigned state = SEED + size;

    function automatic int unsigned next_random();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    task automatic fill(input int unsigned pattern);
      for (int unsigned n = 0; n < LANES_S; n++) begin
        if (pattern == 0) begin
          // Lane index as the value, so a wrong lane is named at once
          post_in[n]  = POST_W'(n);
          delta_in[n] = DELTA_W'(n);
        end else begin
          post_in[n]  = POST_W'(next_random());
          delta_in[n] = DELTA_W'(next_random());
        end
      end
    endtask

    // Compares lanes below Z only and names the first wrong lane
    task automatic check(input int unsigned z, input int unsigned amount, input string how);
      int unsigned bad_post_forward;
      int unsigned bad_post_inverse;
      int unsigned bad_delta_forward;
      int unsigned bad_delta_inverse;
      int unsigned from;
      string       where;

      bad_post_forward  = z;
      bad_post_inverse  = z;
      bad_delta_forward = z;
      bad_delta_inverse = z;
      for (int unsigned r = z; r > 0; r--) begin
        from = source_lane(r - 1, amount, z, 1'b0);
        if (post_forward[r-1] !== post_in[from]) bad_post_forward = r - 1;
        if (delta_forward[r-1] !== delta_in[from]) bad_delta_forward = r - 1;
        from = source_lane(r - 1, amount, z, 1'b1);
        if (post_inverse[r-1] !== post_in[from]) bad_post_inverse = r - 1;
        if (delta_inverse[r-1] !== delta_in[from]) bad_delta_inverse = r - 1;
      end

      where = $sformatf("LANES=%0d COPIES=%0d Z=%0d shift=%0d %s", LANES_S, COPIES_S, z, amount, how);
      tally(bad_post_forward == z,
            $sformatf("%s forward LANE_W=%0d: first wrong lane %0d expected %0h seen %0h", where,
                      POST_W, bad_post_forward,
                      post_in[source_lane(bad_post_forward % z, amount, z, 1'b0)],
                      post_forward[bad_post_forward % z]));
      tally(bad_post_inverse == z,
            $sformatf("%s inverse LANE_W=%0d: first wrong lane %0d expected %0h seen %0h", where,
                      POST_W, bad_post_inverse,
                      post_in[source_lane(bad_post_inverse % z, amount, z, 1'b1)],
                      post_inverse[bad_post_inverse % z]));
      tally(bad_delta_forward == z,
            $sformatf("%s forward LANE_W=%0d: first wrong lane %0d expected %0h seen %0h", where,
                      DELTA_W, bad_delta_forward,
                      delta_in[source_lane(bad_delta_forward % z, amount, z, 1'b0)],
                      delta_forward[bad_delta_forward % z]));
      tally(bad_delta_inverse == z,
            $sformatf("%s inverse LANE_W=%0d: first wrong lane %0d expected %0h seen %0h", where,
                      DELTA_W, bad_delta_inverse,
                      delta_in[source_lane(bad_delta_inverse % z, amount, z, 1'b1)],
                      delta_inverse[bad_delta_inverse % z]));
    endtask

    task automatic apply(input int unsigned quarters, input int unsigned amount,
                         input int unsigned pattern, input string how);
      int unsigned z;
      z = quarters * LANES_S / 4;
      // Every copy is driven with the same shift and quarter
      for (int unsigned copy = 0; copy < COPIES_S; copy++) begin
        shift[copy]   = SHIFT_W_S'(amount);
        quarter[copy] = 2'(quarters - 1);
      end
      fill(pattern);
      #1;
      check(z, amount, how);
    endtask

    // Sequence
    initial begin
      int unsigned z;
      int unsigned amount;
      int unsigned draws;

      #1;
      if (!RANDOM_S) begin
        for (int unsigned quarters = 1; quarters <= 4; quarters++) begin
          z = quarters * LANES_S / 4;
          for (amount = 0; amount < z; amount++) begin
            for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
              apply(quarters, amount, pattern, $sformatf("pattern %0d", pattern));
            end
          end
        end
      end else begin
        // Shift 0 and Z - 1 at every Z, then random Z, shift and data
        for (int unsigned quarters = 1; quarters <= 4; quarters++) begin
          z = quarters * LANES_S / 4;
          apply(quarters, 0, 0, "edge");
          apply(quarters, 0, 1, "edge");
          apply(quarters, z - 1, 0, "edge");
          apply(quarters, z - 1, 1, "edge");
        end
        for (draws = 0; draws < DRAWS; draws++) begin
          int unsigned quarters;
          quarters = next_random() % 4 + 1;
          z = quarters * LANES_S / 4;
          amount = next_random() % z;
          apply(quarters, amount, 1, $sformatf("draw %0d seed %0h", draws, SEED + size));
        end
      end
      done[size] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Closing count
  // ---------------------------------------------------------------------------
  function automatic int unsigned planned(input int unsigned lanes);
    int unsigned shifts;
    if (lanes > EXHAUSTIVE_M) begin
      return 4 * (16 + DRAWS);
    end
    shifts = 0;
    for (int unsigned quarters = 1; quarters <= 4; quarters++) begin
      shifts += quarters * lanes / 4;
    end
    return 4 * PATTERNS * shifts;
  endfunction

  initial begin
    expected_checks = planned(M) + ((SIZES == 2) ? planned(SHIPPED_M) : 0);
    wait (&done);
    $display("dmg_qsn_shifter_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    if ((failed != 0) || (passed != expected_checks)) begin
      $fatal(1, "dmg_qsn_shifter_tb failed, %0d of %0d checks passed", passed, expected_checks);
    end
    $finish;
  end

endmodule
