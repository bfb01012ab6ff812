// =============================================================================
// dmg_cyclic_shifter_tb.sv : every shift of both directions
// =============================================================================

module dmg_cyclic_shifter_tb;
  import dmg_pkg::*;

  localparam int unsigned PRINT_LIMIT = 10;
  localparam int unsigned PATTERNS = 4;

  typedef logic [M-1:0][POST_W-1:0] post_lanes_t;
  typedef logic [M-1:0][DELTA_W-1:0] delta_lanes_t;

  // ---------------------------------------------------------------------------
  // Devices
  // ---------------------------------------------------------------------------
  shift_t       shift;
  post_lanes_t  post_in;
  post_lanes_t  post_forward;
  post_lanes_t  post_back;
  delta_lanes_t delta_in;
  delta_lanes_t delta_inverse;

  dmg_cyclic_shifter #(
      .LANES  (M),
      .LANE_W (POST_W),
      .INVERSE(1'b0)
  ) u_forward (
      .shift   (shift),
      .data_in (post_in),
      .data_out(post_forward)
  );

  dmg_cyclic_shifter #(
      .LANES  (M),
      .LANE_W (POST_W),
      .INVERSE(1'b1)
  ) u_round_trip (
      .shift   (shift),
      .data_in (post_forward),
      .data_out(post_back)
  );

  dmg_cyclic_shifter #(
      .LANES  (M),
      .LANE_W (DELTA_W),
      .INVERSE(1'b1)
  ) u_inverse (
      .shift   (shift),
      .data_in (delta_in),
      .data_out(delta_inverse)
  );

  // ---------------------------------------------------------------------------
  // Tally
  // ---------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned failed = 0;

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

  // ---------------------------------------------------------------------------
  // Stimulus and model
  // ---------------------------------------------------------------------------
  task automatic fill(input int unsigned pattern);
    for (int unsigned n = 0; n < M; n++) begin
      case (pattern)
        0: begin
          // Lane index as the value
          post_in[n]  = POST_W'(n);
          delta_in[n] = DELTA_W'(n);
        end
        1: begin
          post_in[n]  = (n == 0) ? '1 : '0;
          delta_in[n] = (n == M - 1) ? '1 : '0;
        end
        default: begin
          post_in[n]  = POST_W'($urandom);
          delta_in[n] = DELTA_W'($urandom);
        end
      endcase
    end
  endtask

  task automatic check_shift(input int unsigned amount, input int unsigned pattern);
    bit forward_ok;
    bit inverse_ok;

    shift = shift_t'(amount);
    fill(pattern);
    #1;

    forward_ok = 1'b1;
    inverse_ok = 1'b1;
    for (int unsigned r = 0; r < M; r++) begin
      if (post_forward[r] !== post_in[(r+amount)%M]) begin
        forward_ok = 1'b0;
      end
      if (delta_inverse[(r+amount)%M] !== delta_in[r]) begin
        inverse_ok = 1'b0;
      end
    end

    tally(forward_ok, $sformatf("forward shift %0d pattern %0d", amount, pattern));
    tally(inverse_ok, $sformatf("inverse shift %0d pattern %0d", amount, pattern));
    tally(post_back === post_in, $sformatf("round trip shift %0d pattern %0d", amount, pattern));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int unsigned amount = 0; amount < M; amount++) begin
      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        check_shift(amount, pattern);
      end
    end

    $display("dmg_cyclic_shifter_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    if ((failed != 0) || (passed != 3 * M * PATTERNS)) begin
      $fatal(1, "dmg_cyclic_shifter_tb failed");
    end
    $finish;
  end

endmodule
