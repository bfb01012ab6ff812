// =============================================================================
// dmg_settle_props.sv : settled bits and skips against the stopping rule
// =============================================================================

// Row blocks are tracked by their number in the grid, modulo ID_COUNT, and
// not by window index, so a row block that leaves never shares state with the
// one that enters.
module dmg_settle_props
  import dmg_pkg::*;
#(
    parameter type grid_t        = dmg_pkg::grid_t,
    parameter type settle_req_t  = dmg_pkg::settle_req_t,
    parameter type visit_flags_t = dmg_pkg::visit_flags_t,

    // Row blocks are numbered modulo 2^ID_W, which must exceed W + 3, so that
    // a row block of the window, one that has just left and the neighbours of
    // either never share a number.
    parameter int unsigned ID_W = W_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Only the slot end of the grid is read
    /* verilator lint_off UNUSEDSIGNAL */
    input grid_t           grid,
    input logic  [W_W-1:0] window_w,
    input logic            recon_drop,

    input settle_req_t  [R-1:0] req,
    input logic         [R-1:0] skip,
    input logic         [R-1:0] visit,
    input logic         [R-1:0] skipped,
    input visit_flags_t [R-1:0] flags
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ID_COUNT = 2 ** ID_W;
  localparam int unsigned AGE_W = $clog2(ES_F + 1);
  localparam int unsigned REACH = 3;

  typedef logic [ID_W-1:0] id_t;

  // Distance 1 to 3 either way, in or out of the window
  function automatic logic neighbour(input id_t a, input id_t b);
    id_t distance;

    distance = a - b;
    return (distance != '0) && ((distance <= id_t'(REACH)) || (distance >= id_t'(ID_COUNT - REACH)));
  endfunction

  function automatic logic near(input id_t a, input id_t b);
    return (a == b) || neighbour(a, b);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot count
  // ---------------------------------------------------------------------------
  // Row block g enters at cycle 0 of slot g + 1, so in slot s it sits at
  // window index g - s + W.
  id_t slot_q;
  id_t slot_next;
  id_t entering;

  assign slot_next = grid.last ? slot_q + id_t'(1) : slot_q;
  assign entering  = slot_next - id_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_next;
    end
  end

  function automatic logic in_window(input id_t id, input id_t slot, input logic [W_W-1:0] w);
    id_t back;

    back = slot - id_t'(1) - id;
    return back < id_t'(w);
  endfunction

  // ---------------------------------------------------------------------------
  // Requests to visits
  // ---------------------------------------------------------------------------
  // Formed in clock n, loaded with its skip in n + 1, issued in n + 2
  logic [R-1:0] load_valid_q;
  id_t  [R-1:0] load_id_q;
  logic [R-1:0] issue_valid_q;
  id_t  [R-1:0] issue_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q  <= '0;
      load_id_q     <= '0;
      issue_valid_q <= '0;
      issue_id_q    <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        load_valid_q[p] <= req[p].valid;
        load_id_q[p]    <= slot_q - id_t'(window_w) + id_t'(req[p].index);
      end
      issue_valid_q <= load_valid_q;
      issue_id_q    <= load_id_q;
    end
  end

  // Visits by age, age 0 issued in this clock
  logic [R-1:0][D:0] visit_age;
  id_t  [R-1:0][D:0] visit_id;
  logic [R-1:0][D:1] visit_age_q;
  id_t  [R-1:0][D:1] visit_id_q;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      visit_age[p][0] = visit[p];
      visit_id[p][0]  = issue_id_q[p];
      for (int s = 1; s <= D; s++) begin
        visit_age[p][s] = visit_age_q[p][s];
        visit_id[p][s]  = visit_id_q[p][s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_age_q <= '0;
      visit_id_q  <= '0;
    end else begin
      for (int p = 0; p < R; p++) begin
        for (int s = 1; s <= D; s++) begin
          visit_age_q[p][s] <= visit_age[p][s-1];
          visit_id_q[p][s]  <= visit_id[p][s-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settled bits of the rule
  // ---------------------------------------------------------------------------
  // The drop strobe comes one clock ahead of the start of frame that counts
  // it, so the rule sees the drop in the next clock.
  logic drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= recon_drop;
    end
  end

  // Flags that arrive in this clock are known in the next, where the row
  // block of the visit must still be in the window.
  logic [ID_COUNT-1:0]            model_q;
  logic [ID_COUNT-1:0]            model_next;
  logic [ID_COUNT-1:0][AGE_W-1:0] quiet_q;
  logic [ID_COUNT-1:0][AGE_W-1:0] quiet_next;
  logic [ID_COUNT-1:0]            visited_q;
  logic [ID_COUNT-1:0]            visited_next;
  logic [ID_COUNT-1:0]            gained_q;
  logic [ID_COUNT-1:0]            gained_next;
  logic [ID_COUNT-1:0]            reach;
  logic [ID_COUNT-1:0]            gain;

  always_comb begin
    reach = '0;
    gain  = '0;
    for (int q = 0; q < R; q++) begin
      if (flags[q].valid && in_window(visit_id[q][D], slot_next, window_w)) begin
        for (int g = 0; g < ID_COUNT; g++) begin
          if (flags[q].disturb && near(id_t'(g), visit_id[q][D]) &&
              in_window(id_t'(g), slot_next, window_w)) begin
            reach[g] = 1'b1;
          end
        end
        if (!flags[q].disturb) begin
          gain[visit_id[q][D]] = 1'b1;
        end
      end
    end

    for (int g = 0; g < ID_COUNT; g++) begin
      // Rule 2 needs no disturb around it known after the issue of the visit.
      // A drop clears the bits of its own clock, where the flags that arrive
      // are not known yet, so their gain comes after it.
      model_next[g] = ((model_q[g] && !drop_q) || (gain[g] && (int'(quiet_q[g]) >= ES_F))) &&
          !reach[g];
      quiet_next[g] = reach[g] ? AGE_W'(1) :
          (int'(quiet_q[g]) >= ES_F) ? AGE_W'(ES_F) : quiet_q[g] + AGE_W'(1);
      visited_next[g] = visited_q[g];
      gained_next[g]  = gained_q[g] || gain[g];
    end

    for (int p = 0; p < R; p++) begin
      if (visit[p]) begin
        visited_next[issue_id_q[p]] = 1'b1;
      end
    end

    if (grid.last) begin
      model_next[entering]   = 1'b0;
      quiet_next[entering]   = AGE_W'(ES_F);
      visited_next[entering] = 1'b0;
      gained_next[entering]  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q   <= '0;
      quiet_q   <= {ID_COUNT{AGE_W'(ES_F)}};
      visited_q <= '0;
      gained_q  <= '0;
    end else begin
      model_q   <= model_next;
      quiet_q   <= quiet_next;
      visited_q <= visited_next;
      gained_q  <= gained_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Skip of the rule
  // ---------------------------------------------------------------------------
  // In the load clock c - 1 of an issue at c, the visits issued at c - F to
  // c - D are at ages F - 1 and D - 1.
  logic [R-1:0] pending;
  logic [R-1:0] allowed;
  logic [R-1:0] expected;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      pending[p] = 1'b0;
      for (int q = 0; q < R; q++) begin
        for (int s = D - 1; s <= ES_F - 1; s++) begin
          if (visit_age[q][s] && neighbour(load_id_q[p], visit_id[q][s])) begin
            pending[p] = 1'b1;
          end
        end
      end
      allowed[p]  = model_q[load_id_q[p]] && !drop_q && in_window(load_id_q[p], slot_next, window_w);
      expected[p] = load_valid_q[p] && allowed[p] && !pending[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic [R-1:0] first_ok;
  logic [R-1:0] exception_ok;
  logic [R-1:0] entry_ok;
  logic [R-1:0] pending_ok;
  logic [R-1:0] exact_ok;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      first_ok[p]     = !skipped[p] || visited_q[issue_id_q[p]];
      exception_ok[p] = !skip[p] || allowed[p];
      entry_ok[p]     = !skip[p] || gained_q[load_id_q[p]];
      pending_ok[p]   = !skip[p] || !pending[p];
      exact_ok[p]     = skip[p] == expected[p];
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      a_settle_first : assert (&first_ok);
      a_settle_exception : assert (&exception_ok);
      a_settle_entry : assert (&entry_ok);
      a_settle_pending : assert (&pending_ok);
      a_settle_exact : assert (&exact_ok);
    end
  end
`else
  // Lint takes disable iff for a synchronous use of the reset.
  // verilator lint_off SYNCASYNCNET
  a_settle_first :
  assert property (@(posedge clk) disable iff (!rst_n) &first_ok)
  else $error("first visit of a row block skipped, %b", first_ok);

  a_settle_exception :
  assert property (@(posedge clk) disable iff (!rst_n) &exception_ok)
  else $error("skip of a row block whose bit the rule leaves clear, %b", exception_ok);

  a_settle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok)
  else $error("skip of a row block with no clean flags of its own since it entered, %b", entry_ok);

  a_settle_pending :
  assert property (@(posedge clk) disable iff (!rst_n) &pending_ok)
  else $error("skip while a neighbour's landed write has unknown flags, %b", pending_ok);

  a_settle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) &exact_ok)
  else $error("skip %b unlike the rule %b", skip, expected);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
