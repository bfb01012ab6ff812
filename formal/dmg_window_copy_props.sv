// =============================================================================
// dmg_window_copy_props.sv : sequencer copy of W against the applied W
// =============================================================================

// Names of the sequencer are reached by upward reference from the proof
// harness.
module dmg_window_copy_props
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // ---------------------------------------------------------------------------
  // Reads of the copy
  // ---------------------------------------------------------------------------
  // The issue path reads the copy only through a valid window tag, the exit
  // target only in the cycle before capture, and the index wrap can only
  // differ between two fitting values of W once the index reaches D - 1.
  logic [W_W-1:0] applied_w;
  logic           window_busy;
  logic           issue_read;
  logic           wrap_read;
  logic           exit_read;
  logic           copy_read;
  logic           copy_current;

  always_comb begin
    applied_w   = u_core.u_sequencer.applied.w;
    window_busy = 1'b0;
    // Window as the issue sees it, newest first, with the tag of this clock
    for (int d = 0; d < W_MAX; d++) begin
      if (u_core.u_sequencer.tag.strobe) begin
        if (d == 0 ? u_core.u_sequencer.tag.valid : u_core.u_sequencer.history_q[d-1].valid) begin
          window_busy = 1'b1;
        end
      end else if (u_core.u_sequencer.history_q[d].valid) begin
        window_busy = 1'b1;
      end
    end

    issue_read = window_busy;
    wrap_read  = (u_core.u_sequencer.index_now >= W_W'(D - 1));
    exit_read  = (u_core.u_sequencer.grid.cycle == CYCLE_W'(CAPTURE_X - 1));
    copy_read  = issue_read || wrap_read || exit_read;

    copy_current = (u_core.u_sequencer.window_w_q == applied_w) &&
                   (u_core.u_sequencer.newest_index_q == applied_w - W_W'(1)) &&
                   (u_core.u_sequencer.last_index_q == spacing(applied_w) - W_W'(1));
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_window_copy_read : assert (!copy_read || copy_current);
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_window_copy_read :
  assert property (@(posedge clk) disable iff (!rst_n) !copy_read || copy_current)
  else
    $error(
        "copy of W %0d read while the applied W is %0d",
        u_core.u_sequencer.window_w_q,
        applied_w
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
