// =============================================================================
// dmg_msg_store_tb.sv : check-message store unit testbench
// =============================================================================

module dmg_msg_store_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int ENTRIES = 8;
  localparam int MAG_LIMIT = 31;
  localparam int REPORT_MAX = 20;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic       [ENTRY_W-1:0] read_entry;
  logic                     read_first;
  msg_row_t                 read_data;
  msg_write_t               write;

  dmg_msg_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_entry(read_entry),
      .read_first(read_first),
      .read_data (read_data),
      .write     (write)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // One record per check lane, fields kept apart from the packed layout
  int model_min1      [ENTRIES] [M];
  int model_min2      [ENTRIES] [M];
  int model_idx       [ENTRIES] [M];
  int model_sign      [ENTRIES] [M];
  bit written         [ENTRIES];

  bit write_due;
  int write_entry;
  int write_min1      [      M];
  int write_min2      [      M];
  int write_idx       [      M];
  int write_sign      [      M];

  int passed;
  int failed;
  int cycles;
  int hits_first;
  int hits_same_entry;

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void score(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_MAX) begin
        $error("cycle %0d: %s", cycles, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_write(bit allow, bit force_valid);
    write       = '0;
    write_due   = force_valid || (allow && ($urandom_range(3) != 0));
    write_entry = pick(0, ENTRIES - 1);
    write.valid = write_due;
    write.entry = ENTRY_W'(write_entry);
    for (int n = 0; n < M; n++) begin
      write_min1[n] = ($urandom_range(7) == 0) ? MAG_LIMIT : pick(0, MAG_LIMIT);
      write_min2[n] = pick(write_min1[n], MAG_LIMIT);
      write_idx[n] = pick(0, EDGES - 1);
      write_sign[n] = pick(0, (1 << EDGES) - 1);
      write.state[n].min1 = MAG_W'(write_min1[n]);
      write.state[n].min2 = MAG_W'(write_min2[n]);
      write.state[n].idx = EDGE_W'(write_idx[n]);
      write.state[n].sign = EDGES'(write_sign[n]);
    end
  endtask

  task automatic drive_read();
    read_first = ($urandom_range(4) == 0);
    if (write_due && $urandom_range(2) == 0) begin
      read_entry = ENTRY_W'(write_entry);
    end else begin
      read_entry = ENTRY_W'(pick(0, ENTRIES - 1));
    end
    if (read_first) begin
      hits_first++;
    end
    if (write_due && int'(read_entry) == write_entry) begin
      hits_same_entry++;
    end
  endtask

  task automatic drive_idle();
    write      = '0;
    write_due  = 1'b0;
    read_first = 1'b0;
    read_entry = ENTRY_W'(pick(0, ENTRIES - 1));
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A read in the cycle of a write to the same entry sees the old state
  task automatic check_read();
    int entry;
    bit ok;

    entry = int'(read_entry);
    ok    = 1'b1;
    if (read_first) begin
      for (int n = 0; n < M; n++) begin
        if (read_data[n].min1 != '0 || read_data[n].min2 != '0 ||
            read_data[n].idx != '0 || read_data[n].sign != '0) begin
          ok = 1'b0;
        end
      end
      score(ok, $sformatf("first-visit read of entry %0d is not zero", entry));
    end else if (written[entry]) begin
      for (int n = 0; n < M; n++) begin
        if (int'(read_data[n].min1) != model_min1[entry][n] ||
            int'(read_data[n].min2) != model_min2[entry][n] ||
            int'(read_data[n].idx) != model_idx[entry][n] ||
            int'(read_data[n].sign) != model_sign[entry][n]) begin
          ok = 1'b0;
        end
      end
      score(ok, $sformatf("read of entry %0d", entry));
    end
  endtask

  task automatic update_model();
    if (write_due) begin
      written[write_entry] = 1'b1;
      for (int n = 0; n < M; n++) begin
        model_min1[write_entry][n] = write_min1[n];
        model_min2[write_entry][n] = write_min2[n];
        model_idx[write_entry][n]  = write_idx[n];
        model_sign[write_entry][n] = write_sign[n];
      end
    end
  endtask

  task automatic finish_cycle();
    @(negedge clk);
    check_read();
    @(posedge clk);
    update_model();
    cycles++;
    #1;
  endtask

  task automatic sweep_entries();
    for (int e = 0; e < ENTRIES; e++) begin
      drive_idle();
      read_entry = ENTRY_W'(e);
      finish_cycle();
    end
  endtask

  // Reset in mid-traffic. The row processor is in reset too, so its valid
  // drops with rst_n, and the store must keep its contents.
  task automatic reset_pulse(int length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    drive_idle();
    repeat (length) begin
      read_first = ($urandom_range(1) == 0);
      read_entry = ENTRY_W'(pick(0, ENTRIES - 1));
      @(negedge clk);
      check_read();
      @(posedge clk);
      update_model();
      cycles++;
    end
    #1;
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int total;

    passed          = 0;
    failed          = 0;
    cycles          = 0;
    hits_first      = 0;
    hits_same_entry = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      written[e] = 1'b0;
    end

    if (ENTRIES != W_MAX) begin
      failed++;
      $error("the model holds %0d entries, the store %0d", ENTRIES, W_MAX);
    end

    if (!$value$plusargs("cycles=%d", total)) begin
      total = (M > 32) ? 300 : 2000;
    end
    $display("message store testbench, M = %0d, %0d cycles", M, total);

    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Fill every entry, first cycle after reset included, with first-visit
    // reads of the entry being written
    for (int e = 0; e < ENTRIES; e++) begin
      drive_write(1'b1, 1'b1);
      write_entry = e;
      write.entry = ENTRY_W'(e);
      read_entry  = ENTRY_W'(e);
      read_first  = 1'b1;
      finish_cycle();
    end
    sweep_entries();

    // Random traffic, resets in the middle
    for (int i = 0; i < total; i++) begin
      if (i == total / 3 || i == (2 * total) / 3) begin
        reset_pulse(2 + i % 3);

        // Write and read in the first cycle after the release
        drive_write(1'b1, 1'b1);
        drive_read();
        finish_cycle();
      end
      drive_write(1'b1, 1'b0);
      drive_read();
      finish_cycle();
    end
    sweep_entries();

    $display("coverage: %0d first-visit reads, %0d reads of the entry being written", hits_first,
             hits_same_entry);
    if (hits_first == 0 || hits_same_entry == 0) begin
      failed++;
      $error("a required case was never reached");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "message store testbench failed");
    end
    $finish;
  end

endmodule
