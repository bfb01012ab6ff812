// =============================================================================
// dmg_settle_formal.sv : settle unit with free requests and flags
// =============================================================================

module dmg_settle_formal
  import dmg_pkg::*;
#(
    parameter int unsigned SET_W = 4,
    parameter int unsigned SET_P = P_MIN,

    // Sixteen row block numbers in the props keep the induction small
    parameter int unsigned SET_ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Free steps, ES of the frame of each step, disturb of each visit's
    // flags and reconfiguration drops
    input settle_req_t [R-1:0] req,
    input logic        [R-1:0] es,
    input logic        [R-1:0] disturb,
    input logic                recon_drop
);

  localparam logic [W_W-1:0] WINDOW_W = W_W'(SET_W);

  if ((2 ** SET_ID_W) <= (SET_W + 3)) begin : g_id_check
    $error("row block numbers of the props alias within W + 3");
  end

  // ---------------------------------------------------------------------------
  // Slot grid
  // ---------------------------------------------------------------------------
  grid_t                grid;
  logic  [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q == CYCLE_W'(SET_P - 1)) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CYCLE_W'(1);
    end
  end

  always_comb begin
    grid.cycle = cycle_q;
    grid.first = cycle_q == '0;
    grid.last  = cycle_q == CYCLE_W'(SET_P - 1);
  end

  // ---------------------------------------------------------------------------
  // Code table and write-back
  // ---------------------------------------------------------------------------
  // A step is loaded one clock after it is formed, with the skip of that
  // clock, and its flags come D clocks after its issue.
  logic         [R-1:0] skip;
  logic         [R-1:0] load_valid_q;
  logic         [R-1:0] load_es_q;
  logic         [R-1:0] visit_q;
  logic         [R-1:0] skipped_q;
  logic         [R-1:0] trail_q     [D];
  visit_flags_t [R-1:0] flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= '0;
      load_es_q    <= '0;
      visit_q      <= '0;
      skipped_q    <= '0;
      for (int d = 0; d < D; d++) begin
        trail_q[d] <= '0;
      end
    end else begin
      for (int p = 0; p < R; p++) begin
        load_valid_q[p] <= req[p].valid;
        load_es_q[p]    <= es[p];
        visit_q[p]      <= load_valid_q[p] && !(skip[p] && load_es_q[p]);
        skipped_q[p]    <= load_valid_q[p] && skip[p] && load_es_q[p];
      end
      trail_q[0] <= visit_q;
      for (int d = 1; d < D; d++) begin
        trail_q[d] <= trail_q[d-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < R; p++) begin
      flags[p].valid   = trail_q[D-1][p];
      flags[p].disturb = disturb[p];
    end
  end

  // Steps of the sequencer lie in the window, and each is issued in the slot
  // that formed it, at cycle A or later
`ifdef FORMAL
  always_comb begin
    for (int p = 0; p < R; p++) begin
      assume (!req[p].valid || (req[p].index < WINDOW_W));
      assume (!req[p].valid || (cycle_q < CYCLE_W'(SET_P - ISSUE_A)));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Settle unit
  // ---------------------------------------------------------------------------
  dmg_settle u_settle (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .window_w  (WINDOW_W),
      .recon_drop(recon_drop),
      .req       (req),
      .visit     (visit_q),
      .skipped   (skipped_q),
      .flags     (flags),
      .skip      (skip)
  );

  dmg_settle_props #(
      .ID_W(SET_ID_W)
  ) u_settle_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .grid      (grid),
      .window_w  (WINDOW_W),
      .recon_drop(recon_drop),
      .req       (req),
      .skip      (skip),
      .visit     (visit_q),
      .skipped   (skipped_q),
      .flags     (flags)
  );

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // The bits, the visit history and the step delay line match the state of
  // the rule, with window index g - s + W for row block g in slot s.
`ifdef FORMAL
  typedef logic [SET_ID_W-1:0] id_t;

  localparam int unsigned ID_COUNT = 2 ** SET_ID_W;
  localparam int unsigned LEAD = 2;
  localparam int unsigned AGE_LAST = LEAD + D;

  // Row block of each stage of the delay line, from the props' own records
  id_t [R-1:0][AGE_LAST:1] step_id;

  always_comb begin
    for (int p = 0; p < R; p++) begin
      step_id[p][1] = u_settle_props.load_id_q[p];
      step_id[p][2] = u_settle_props.issue_id_q[p];
      for (int s = 1; s <= D; s++) begin
        step_id[p][LEAD+s] = u_settle_props.visit_id_q[p][s];
      end
    end
  end

  id_t                             base;
  logic [   W_MAX-1:0]             bits_ok;
  logic [       R-1:0][       D:1] history_ok;
  logic [       R-1:0]             ahead_ok;
  logic [       R-1:0][AGE_LAST:1] line_ok;
  logic [ID_COUNT-1:0]             state_ok;

  always_comb begin
    base = u_settle_props.slot_q - id_t'(SET_W);

    for (int k = 0; k < W_MAX; k++) begin
      if (k < SET_W) begin
        bits_ok[k] = u_settle.settled_q[k] == u_settle_props.model_q[base+id_t'(k)];
      end else begin
        bits_ok[k] = !u_settle.settled_q[k];
      end
    end

    // A valid stage of age a was formed a clocks ago in a cycle below P - A
    // and holds the index of its row block, which was in the window then.
    // Stages up to LEAD have seen no slide, older ones one at most. The index
    // is bounded on its own as well, because the row block numbers are
    // narrower than the index.
    for (int p = 0; p < R; p++) begin
      for (int a = 1; a <= AGE_LAST; a++) begin
        int unsigned formed_cycle;
        id_t         slid;

        formed_cycle = (int'(cycle_q) >= a) ? int'(cycle_q) - a : int'(cycle_q) + SET_P - a;
        slid = (formed_cycle + a >= SET_P) ? id_t'(1) : '0;
        line_ok[p][a] = !u_settle.step_q[p][a].valid ||
            ((formed_cycle < SET_P - ISSUE_A) &&
             (id_t'(u_settle.step_q[p][a].index) == step_id[p][a] - base) &&
             (step_id[p][a] - base + slid < id_t'(SET_W)) &&
             ($signed(u_settle.step_q[p][a].index) >= -int'(slid)) &&
             ($signed(u_settle.step_q[p][a].index) < int'(SET_W) - int'(slid)));
      end

      ahead_ok[p] = (u_settle.step_q[p][1].valid == u_settle_props.load_valid_q[p]) &&
          (u_settle.step_q[p][LEAD].valid == u_settle_props.issue_valid_q[p]) &&
          (load_valid_q[p] == u_settle_props.load_valid_q[p]) &&
          (u_settle.drop_q == u_settle_props.drop_q) &&
          (visit_q[p] == (u_settle_props.issue_valid_q[p] && !skipped_q[p]));

      for (int s = 1; s <= D; s++) begin
        id_t  id;
        logic blocked;

        id = u_settle_props.visit_id_q[p][s];
        blocked = int'(u_settle_props.quiet_q[id]) <= s;
        history_ok[p][s] = (u_settle.visit_q[p][s] == u_settle_props.visit_age_q[p][s]) &&
            (!u_settle.visit_q[p][s] || u_settle.step_q[p][LEAD+s].valid) &&
            (trail_q[s-1][p] == u_settle_props.visit_age_q[p][s]) &&
            (!u_settle.visit_q[p][s] ||
             (u_settle_props.visited_q[id] && (u_settle.blocked_q[p][s] == blocked)) ||
             !u_settle_props.in_window(id, u_settle_props.slot_q, WINDOW_W));
      end
    end

    for (int g = 0; g < ID_COUNT; g++) begin
      state_ok[g] = !u_settle_props.in_window(id_t'(g), u_settle_props.slot_q, WINDOW_W) ||
          ((!u_settle_props.model_q[g] || u_settle_props.gained_q[g]) &&
           (!u_settle_props.gained_q[g] || u_settle_props.visited_q[g]) &&
           (int'(u_settle_props.quiet_q[g]) <= ES_F) && (u_settle_props.quiet_q[g] != '0));
    end
  end

  always_comb begin
    if (rst_n) begin
      a_link_grid : assert (cycle_q < CYCLE_W'(SET_P));
      a_link_bits : assert (&bits_ok);
      a_link_line : assert (&line_ok);
      a_link_history : assert (&history_ok);
      a_link_ahead : assert (&ahead_ok);
      a_link_state : assert (&state_ok);
    end
  end
`endif

  dmg_formal_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
