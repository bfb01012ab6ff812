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

    // Read
    input  logic     [ENTRY_W-1:0] read_entry,
    input  logic                   read_first,
    output msg_row_t               read_data,

    // Write
    input msg_write_t write
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  msg_row_t entry_data[W_MAX];

  for (genvar e = 0; e < W_MAX; e++) begin : g_entry
    logic     write_hit;
    msg_row_t state_q;

    assign write_hit = write.valid && (write.entry == ENTRY_W'(e));

    // No reset on the message state. Reset leaves the store alone, and a
    // first visit reads zero and writes the entry before it is read again.
    always_ff @(posedge clk) begin
      if (write_hit) begin
        state_q <= write.state;
      end
    end

    assign entry_data[e] = state_q;
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  always_comb begin
    read_data = entry_data[0];
    foreach (entry_data[e]) begin
      if (read_entry == ENTRY_W'(e)) begin
        read_data = entry_data[e];
      end
    end
    if (read_first) begin
      read_data = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic write_entry_ok;
  logic read_entry_ok;
  logic write_order_ok;

  // The read comes without a valid, so only a known entry is range checked
  always_comb begin
    write_entry_ok = !$isunknown(write.entry) && (int'(write.entry) < W_MAX);
    read_entry_ok  = read_first || $isunknown(read_entry) || (int'(read_entry) < W_MAX);
    write_order_ok = 1'b1;
    for (int n = 0; n < M; n++) begin
      if (write.state[n].min1 > write.state[n].min2) begin
        write_order_ok = 1'b0;
      end
    end
  end

  // Checked in reset too, because the row processor must hold its valid low
  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !write.valid)
  else $error("message store written during reset");

  a_write_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n) write.valid |-> write_entry_ok)
  else $error("message write entry %0d out of range", write.entry);

  a_write_min_order :
  assert property (@(posedge clk) disable iff (!rst_n) write.valid |-> write_order_ok)
  else $error("message write to entry %0d has min1 above min2", write.entry);

  a_read_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_entry_ok)
  else $error("message read entry %0d out of range", read_entry);
`endif

endmodule
