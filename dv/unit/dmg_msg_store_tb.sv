// =============================================================================
// dmg_msg_store_tb.sv : check-message store unit testbench
// =============================================================================

module dmg_msg_store_tb;
  import dmg_pkg::*;

  localparam int CLOCK_PERIOD = 10;
  localparam int ENTRIES = 8 * R;
  localparam int MAG_LIMIT = 31;
  localparam int REPORT_MAX = 20;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  logic       [R-1:0][ENTRY_W-1:0] read_entry;
  logic       [R-1:0]              read_first;
  msg_row_t   [R-1:0]              read_data;
  msg_write_t [R-1:0]              write;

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

  bit write_due       [      R];
  int write_entry     [      R];
  int write_min1      [      R] [M];
  int write_min2      [      R] [M];
  int write_idx       [      R] [M];
  int write_sign      [      R] [M];

  int passed;
  int failed;
  int cycles;
  int hits_first;
  int hits_same_entry;
  int hits_pair_write;
  int hits_same_read;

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
  // The write entries of a cycle differ, as two row blocks of a pair never
  // share an entry
  task automatic drive_write(bit allow, bit force_valid);
    write = '0;
    for (int p = 0; p < R; p++) begin
      write_due[p] = force_valid || (allow && ($urandom_range(3) != 0));
      do begin
        write_entry[p] = pick(0, ENTRIES - 1);
      end while (p > 0 && write_due[0] && write_due[p] && write_entry[p] == write_entry[0]);
      write[p].valid = write_due[p];
      write[p].entry = ENTRY_W'(write_entry[p]);
      for (int n = 0; n < M; n++) begin
        write_min1[p][n] = ($urandom_range(7) == 0) ? MAG_LIMIT : pick(0, MAG_LIMIT);
        write_min2[p][n] = pick(write_min1[p][n], MAG_LIMIT);
        write_idx[p][n] = pick(0, EDGES - 1);
        write_sign[p][n] = pick(0, (1 << EDGES) - 1);
        write[p].state[n].min1 = MAG_W'(write_min1[p][n]);
        write[p].state[n].min2 = MAG_W'(write_min2[p][n]);
        write[p].state[n].idx = EDGE_W'(write_idx[p][n]);
        write[p].state[n].sign = EDGES'(write_sign[p][n]);
      end
    end
    if (R > 1 && write_due[0] && write_due[R-1]) begin
      hits_pair_write++;
    end
  endtask

  // Reads come without a valid, so the two ports may read one entry
  task automatic drive_read();
    for (int p = 0; p < R; p++) begin
      int aim;

      aim = pick(0, R - 1);
      read_first[p] = ($urandom_range(4) == 0);
      if (write_due[aim] && $urandom_range(2) == 0) begin
        read_entry[p] = ENTRY_W'(write_entry[aim]);
      end else if (p > 0 && $urandom_range(3) == 0) begin
        read_entry[p] = read_entry[0];
      end else begin
        read_entry[p] = ENTRY_W'(pick(0, ENTRIES - 1));
      end
      if (read_first[p]) begin
        hits_first++;
      end
      if (write_due[aim] && int'(read_entry[p]) == write_entry[aim]) begin
        hits_same_entry++;
      end
      if (p > 0 && read_entry[p] == read_entry[0]) begin
        hits_same_read++;
      end
    end
  endtask

  task automatic drive_idle();
    write = '0;
    for (int p = 0; p < R; p++) begin
      write_due[p]  = 1'b0;
      read_first[p] = 1'b0;
      read_entry[p] = ENTRY_W'(pick(0, ENTRIES - 1));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // A read in the cycle of a write to the same entry sees the old state
  task automatic check_read();
    for (int p = 0; p < R; p++) begin
      int entry;
      bit ok;

      entry = int'(read_entry[p]);
      ok    = 1'b1;
      if (read_first[p]) begin
        for (int n = 0; n < M; n++) begin
          if (read_data[p][n].min1 != '0 || read_data[p][n].min2 != '0 ||
              read_data[p][n].idx != '0 || read_data[p][n].sign != '0) begin
            ok = 1'b0;
          end
        end
        score(ok, $sformatf("first-visit read of port %0d entry %0d is not zero", p, entry));
      end else if (written[entry]) begin
        for (int n = 0; n < M; n++) begin
          if (int'(read_data[p][n].min1) != model_min1[entry][n] ||
              int'(read_data[p][n].min2) != model_min2[entry][n] ||
              int'(read_data[p][n].idx) != model_idx[entry][n] ||
              int'(read_data[p][n].sign) != model_sign[entry][n]) begin
            ok = 1'b0;
          end
        end
        score(ok, $sformatf("read of port %0d entry %0d", p, entry));
      end
    end
  endtask

  task automatic update_model();
    for (int p = 0; p < R; p++) begin
      if (write_due[p]) begin
        written[write_entry[p]] = 1'b1;
        for (int n = 0; n < M; n++) begin
          model_min1[write_entry[p]][n] = write_min1[p][n];
          model_min2[write_entry[p]][n] = write_min2[p][n];
          model_idx[write_entry[p]][n]  = write_idx[p][n];
          model_sign[write_entry[p]][n] = write_sign[p][n];
        end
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
      for (int p = 0; p < R; p++) begin
        read_entry[p] = ENTRY_W'((e + p) % ENTRIES);
      end
      finish_cycle();
    end
  endtask

  // Reset in mid-traffic. The row processors are in reset too, so their valids
  // drop with rst_n, and the store must keep its contents.
  task automatic reset_pulse(int length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    drive_idle();
    repeat (length) begin
      for (int p = 0; p < R; p++) begin
        read_first[p] = ($urandom_range(1) == 0);
        read_entry[p] = ENTRY_W'(pick(0, ENTRIES - 1));
      end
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
    hits_pair_write = 0;
    hits_same_read  = 0;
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
    $display("message store testbench, M = %0d, R = %0d, %0d cycles", M, R, total);

    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Fill every entry, first cycle after reset included, with first-visit
    // reads of the entries being written
    for (int e = 0; e < ENTRIES; e += R) begin
      drive_write(1'b1, 1'b1);
      for (int p = 0; p < R; p++) begin
        write_entry[p] = e + p;
        write[p].entry = ENTRY_W'(e + p);
        read_entry[p]  = ENTRY_W'(e + p);
        read_first[p]  = 1'b1;
      end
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

    $display(
        "coverage: %0d first-visit reads, %0d reads of an entry being written, %0d cycles with two writes, %0d reads of one entry on two ports",
        hits_first, hits_same_entry, hits_pair_write, hits_same_read);
    if (hits_first == 0 || hits_same_entry == 0 ||
        (R > 1 && (hits_pair_write == 0 || hits_same_read == 0))) begin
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
