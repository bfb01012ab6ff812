// =============================================================================
// dmg_msg_store.sv : check-message entries in flops
// =============================================================================

module dmg_msg_store
  import dmg_pkg::*;
#(
    parameter type msg_row_t   = dmg_pkg::msg_row_t,
    parameter type msg_write_t = dmg_pkg::msg_write_t
) (
    input logic clk,
    // Qualifies the checks only, the store keeps no control state
    input logic rst_n,

    // Reads, one for each row processor
    input  logic     [R-1:0][ENTRY_W-1:0] read_entry,
    input  logic     [R-1:0]              read_first,
    output msg_row_t [R-1:0]              read_data,

    // Writes, always to different entries
    input msg_write_t [R-1:0] write
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  msg_row_t entry_data[W_MAX];

  for (genvar e = 0; e < W_MAX; e++) begin : g_entry
    logic     [R-1:0] write_hit;
    msg_row_t         write_state;
    msg_row_t         state_q;

    // The write entries of a cycle differ, so the port data is OR-ed
    always_comb begin
      write_state = '0;
      for (int p = 0; p < R; p++) begin
        write_hit[p] = write[p].valid && (write[p].entry == ENTRY_W'(e));
        if (write_hit[p]) begin
          write_state = write_state | write[p].state;
        end
      end
    end

    // No reset on the message state. Reset leaves the store alone, and a
    // first visit reads zero and writes the entry before it is read again.
    always_ff @(posedge clk) begin
      if (write_hit != '0) begin
        state_q <= write_state;
      end
    end

    assign entry_data[e] = state_q;
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < R; p++) begin
      read_data[p] = entry_data[0];
      foreach (entry_data[e]) begin
        if (read_entry[p] == ENTRY_W'(e)) begin
          read_data[p] = entry_data[e];
        end
      end
      if (read_first[p]) begin
        read_data[p] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [R-1:0] write_entry_ok;
  logic [R-1:0] read_entry_ok;
  logic [R-1:0] write_order_ok;
  logic [R-1:0] write_valid;
  logic         writes_apart;

  // The reads come without a valid, so only a known entry is range checked
  always_comb begin
    for (int p = 0; p < R; p++) begin
      write_entry_ok[p] = !$isunknown(write[p].entry) && (int'(write[p].entry) < W_MAX);
      read_entry_ok[p] = read_first[p] || $isunknown(read_entry[p]) ||
          (int'(read_entry[p]) < W_MAX);
      write_valid[p] = write[p].valid;
      write_order_ok[p] = 1'b1;
      for (int n = 0; n < M; n++) begin
        if (write[p].state[n].min1 > write[p].state[n].min2) begin
          write_order_ok[p] = 1'b0;
        end
      end
    end
    writes_apart = 1'b1;
    for (int p = 0; p < R; p++) begin
      for (int q = p + 1; q < R; q++) begin
        if (write[p].valid && write[q].valid && (write[p].entry == write[q].entry)) begin
          writes_apart = 1'b0;
        end
      end
    end
  end

  // Checked in reset too, because the row processors must hold their valids low
  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> (write_valid == '0))
  else $error("message store written during reset");

  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) writes_apart)
  else $error("two message writes to one entry");

  for (genvar p = 0; p < R; p++) begin : g_check_port
    a_write_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n) write[p].valid |-> write_entry_ok[p])
    else $error("message write entry %0d of port %0d out of range", write[p].entry, p);

    a_write_min_order :
    assert property (@(posedge clk) disable iff (!rst_n) write[p].valid |-> write_order_ok[p])
    else $error("message write to entry %0d of port %0d has min1 above min2", write[p].entry, p);

    a_read_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n) read_entry_ok[p])
    else $error("message read entry %0d of port %0d out of range", read_entry[p], p);
  end
`endif

endmodule
