// =============================================================================
// dmg_writeback_invariants.sv : induction invariants of the write-back proof
// =============================================================================

// Names of the design are reached by upward reference from the proof harness.
module dmg_writeback_invariants
  import dmg_pkg::*;
#(
    parameter int unsigned SET_W = 4,
    parameter int unsigned SET_I = 2,
    parameter int unsigned SET_P = 16,
    parameter int unsigned SET_L = 16
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned HISTORY = W_MAX + 1;
  localparam int unsigned CHECKS = 6;

  // Bank of the slot that lies back slots before the current one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] bank_back(input logic [BANK_W-1:0] bank,
                                                  input int unsigned back);
    int unsigned result;

    result = (int'(bank) + NB - (back % NB)) % NB;
    return BANK_W'(result);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Design state
  // ---------------------------------------------------------------------------
  // Tags carry fields that these checks do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [CYCLE_W-1:0] cycle;
  logic      [ BANK_W-1:0] bank;
  logic                    idle;
  logic                    busy;
  logic      [    W_W-1:0] left;
  logic      [    W_W-1:0] applied_w;
  logic      [CYCLE_W-1:0] applied_p;
  slot_tag_t               tag;
  logic      [ CHECKS-1:0] ok;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cycle     = u_core.u_slotter.cycle_q;
    bank      = u_core.u_slotter.bank_q;
    idle      = u_core.u_slotter.idle_q;
    busy      = u_core.u_slotter.slot_valid_q;
    left      = u_core.u_slotter.left_q;
    applied_w = u_core.u_code_table.applied_q.w;
    applied_p = CYCLE_W'(u_core.u_code_table.applied_q.p);
    tag       = u_core.u_slotter.tag_q;
  end

  // ---------------------------------------------------------------------------
  // Grid and issue counters
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [W_W-1:0] spacing_w;
    int unsigned    count;

    spacing_w = spacing(applied_w);
    count = int'(u_core.u_sequencer.pass_q) * int'(spacing_w) + int'(u_core.u_sequencer.index_q);

    // The grid wraps at the applied P, and the reset set stays applied up
    // to the first take
    ok[0] = (u_core.u_slotter.first_q == (cycle == '0)) &&
            (u_core.u_slotter.last_q == (cycle == applied_p - CYCLE_W'(1))) &&
            (cycle < applied_p) && (bank < BANK_W'(NB)) && !u_core.u_slotter.wait_q &&
            (((applied_p == CYCLE_W'(SET_P)) && (applied_w == W_W'(SET_W))) ||
             (idle && (applied_p == CYCLE_W'(CFG_RESET.p)) && (applied_w == CFG_RESET.w)));

    // Pass and index of the clock after cycle c are the quotient and the
    // remainder of c by the spacing
    ok[1] = (u_core.u_sequencer.index_q < spacing_w) && ((cycle == '0) || (count == int'(cycle)));
  end

  // ---------------------------------------------------------------------------
  // Tags, history and commits
  // ---------------------------------------------------------------------------
  // Slot g sits in bank g mod NB, the tag of a slot is taken at cycle 0 of
  // the next, and its commit follows at cycles 0 and 1 of the next. The
  // history keeps its oldest tags for one clock after the decoder turns idle.
  always_comb begin
    logic [I_W-1:0] tag_iterations;
    logic [I_W-1:0] frame_iterations;

    tag_iterations = u_core.u_code_table.context_q[tag.ctx].i;
    frame_iterations = u_core.u_code_table.context_q[u_core.u_slotter.frame_ctx_q].i;

    // A context tag names one of the CONTEXTS contexts, which is not every
    // value of its field at R = 2. The context that the next start of frame
    // takes is held to the same range, or that start loads none of them.
    ok[2] = (!tag.valid || ((tag.bank == bank_back(bank, 1)) && (tag_iterations == I_W'(SET_I)) &&
                            (int'(tag.ctx) < CONTEXTS))) &&
        (!busy || ((frame_iterations == I_W'(SET_I)) &&
                   (int'(u_core.u_slotter.frame_ctx_q) < CONTEXTS))) &&
        (int'(u_core.u_slotter.ctx_next_q) < CONTEXTS);

    ok[3] = 1'b1;
    for (int d = 0; d < HISTORY; d++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_tag_t             entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic        [I_W-1:0] iterations;
      int unsigned           back;

      entry      = u_core.u_sequencer.history_q[d];
      iterations = u_core.u_code_table.context_q[entry.ctx].i;
      back       = d + ((cycle == '0) ? 2 : 1);
      if (entry.valid) begin
        if (idle && ((cycle != '0) || (d <= SET_W))) begin
          ok[3] = 1'b0;
        end
        if ((entry.bank != bank_back(bank, back)) || (iterations != I_W'(SET_I)) ||
            (int'(entry.ctx) >= CONTEXTS)) begin
          ok[3] = 1'b0;
        end
      end
    end

    ok[4] = 1'b1;
    for (int d = 0; d < COMMIT_C; d++) begin
      if (u_core.u_slotter.commit_step_q[d].valid &&
          ((cycle != CYCLE_W'(d)) || idle ||
           (u_core.u_slotter.commit_step_q[d].bank != bank_back(
              bank, 1
          )))) begin
        ok[4] = 1'b0;
      end
    end
  end

  // After the last position of a frame the slots behind it stay empty
  always_comb begin
    logic [POS_W-1:0] position;

    position = u_core.u_slotter.pos_q;

    ok[5] = (left <= W_W'(SET_W + 2)) && (!idle || (!busy && (left == '0))) &&
            (idle || busy || (left != '0)) && ((left == '0) || !busy) &&
            (!tag.valid || (!idle && ((left == '0) || (left == W_W'(SET_W + 2)))));
    if (busy) begin
      ok[5] = ok[5] && (position < POS_W'(SET_L)) && (u_core.u_slotter.frame_l_q == L_W'(SET_L)) &&
              (u_core.u_slotter.slot_last_q == (position == POS_W'(SET_L - 1)));
    end
    for (int d = 0; d < HISTORY; d++) begin
      int unsigned back;

      back = d + ((cycle == '0) ? 2 : 1);
      if (u_core.u_sequencer.history_q[d].valid && (left != '0) &&
          (back + int'(left) < SET_W + 3)) begin
        ok[5] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    a_invariant_grid : assert (ok[0]);
    a_invariant_counters : assert (ok[1]);
    a_invariant_tag : assert (ok[2]);
    a_invariant_history : assert (ok[3]);
    a_invariant_commit : assert (ok[4]);
    a_invariant_drain : assert (ok[5]);
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar n = 0; n < CHECKS; n++) begin : g_check
    a_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) ok[n])
    else $error("write-back invariant %0d broken", n);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
