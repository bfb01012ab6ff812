// =============================================================================
// dmg_check_unit.sv : offset min-sum update of one degree-8 check
// =============================================================================

module dmg_check_unit
  import dmg_pkg::*;
#(
    parameter type state_t = dmg_pkg::msg_state_t
) (
    input logic clk,
    input logic rst_n,

    // Load step
    input logic               load_enable,
    input logic               first,
    input state_t             state,
    input post_t  [EDGES-1:0] lambda,

    // Sort step
    input logic             sort_enable,
    input logic [EDGES-1:0] sort_present,

    // Update step
    input  logic   [EDGES-1:0] update_present,
    output delta_t [EDGES-1:0] delta,
    output state_t             state_new
);

  typedef logic signed [Q_W-1:0] q_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [EDGE_W-1:0] edge_index_t;

  // Sort key: the clipped magnitude with an absent flag above it
  typedef logic [MAG_W:0] key_t;

  typedef struct packed {
    key_t        min1;
    key_t        min2;
    edge_index_t idx;
  } sorted_t;

  localparam key_t KEY_NONE = '1;
  localparam mag_t MAG_CLIP = mag_t'(MAG_MAX);
  localparam mag_t OFFSET = mag_t'(BETA);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic q_t message_value(input logic sign, input mag_t magnitude);
    q_t value;
    value = q_t'(magnitude);
    return sign ? -value : value;
  endfunction

  function automatic q_t old_message(input state_t stored, input edge_index_t e);
    mag_t magnitude;
    magnitude = (stored.idx == e) ? stored.min2 : stored.min1;
    return message_value(stored.sign[e], magnitude);
  endfunction

  function automatic mag_t offset_magnitude(input mag_t magnitude);
    return (magnitude > OFFSET) ? magnitude - OFFSET : '0;
  endfunction

  function automatic sorted_t merge(input sorted_t low, input sorted_t high);
    sorted_t result;
    if (high.min1 < low.min1) begin
      result.min1 = high.min1;
      result.idx  = high.idx;
      result.min2 = (low.min1 < high.min2) ? low.min1 : high.min2;
    end else begin
      result.min1 = low.min1;
      result.idx  = low.idx;
      result.min2 = (high.min1 < low.min2) ? high.min1 : low.min2;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Load step
  // ---------------------------------------------------------------------------
  state_t             load_state;
  q_t     [EDGES-1:0] load_q;

  assign load_state = first ? '0 : state;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      load_q[e] = q_t'(lambda[e]) - old_message(load_state, edge_index_t'(e));
    end
  end

  // Data registers carry no reset, the row processor qualifies them
  q_t     [EDGES-1:0] sort_q;
  state_t             sort_state;

  always_ff @(posedge clk) begin
    if (load_enable) begin
      sort_q     <= load_q;
      sort_state <= load_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Sort step
  // ---------------------------------------------------------------------------
  logic [EDGES-1:0] negative;
  key_t [EDGES-1:0] key;
  logic             parity;
  logic [EDGES-1:0] sort_sign;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      q_t   magnitude;
      mag_t clipped;

      negative[e] = sort_q[e][Q_W-1];
      magnitude   = negative[e] ? -sort_q[e] : sort_q[e];
      clipped     = (magnitude > q_t'(MAG_MAX)) ? MAG_CLIP : magnitude[MAG_W-1:0];
      key[e]      = sort_present[e] ? {1'b0, clipped} : KEY_NONE;
    end
  end

  // Sign of each new message
  assign parity    = ^(negative & sort_present);
  assign sort_sign = ({EDGES{parity}} ^ negative) & sort_present;

  // Two smallest keys, heap order with the root at node 1
  sorted_t node[1:2*EDGES-1];

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      node[EDGES+e].min1 = key[e];
      node[EDGES+e].min2 = KEY_NONE;
      node[EDGES+e].idx  = edge_index_t'(e);
    end
    for (int n = EDGES - 1; n >= 1; n--) begin
      node[n] = merge(node[2*n], node[2*n+1]);
    end
  end

  mag_t                    update_min1;
  mag_t                    update_min2;
  edge_index_t             update_idx;
  logic        [EDGES-1:0] update_sign;
  state_t                  update_state;

  always_ff @(posedge clk) begin
    if (sort_enable) begin
      update_min1  <= node[1].min1[MAG_W-1:0];
      update_min2  <= node[1].min2[MAG_W-1:0];
      update_idx   <= node[1].idx;
      update_sign  <= sort_sign;
      update_state <= sort_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Update step
  // ---------------------------------------------------------------------------
  mag_t min1_offset;
  mag_t min2_offset;

  assign min1_offset = offset_magnitude(update_min1);
  assign min2_offset = offset_magnitude(update_min2);

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      mag_t   magnitude;
      q_t     new_value;
      q_t     old_value;
      delta_t difference;

      magnitude  = (update_idx == edge_index_t'(e)) ? min2_offset : min1_offset;
      new_value  = message_value(update_sign[e], magnitude);
      old_value  = old_message(update_state, edge_index_t'(e));
      difference = delta_t'(new_value - old_value);
      delta[e]   = update_present[e] ? difference : '0;
    end
  end

  always_comb begin
    state_new      = '0;
    state_new.min1 = min1_offset;
    state_new.min2 = min2_offset;
    state_new.idx  = update_idx;
    state_new.sign = update_sign;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // rst_n only qualifies the assertions, the unit holds no control state.
`ifndef SYNTHESIS
  a_sort_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_enable |-> !node[1].min2[MAG_W] && sort_present[node[1].idx])
  else $error("check unit sorted fewer than two present edges");

  a_sort_order :
  assert property (@(posedge clk) disable iff (!rst_n) sort_enable |-> node[1].min1 <= node[1].min2)
  else $error("check unit min1 %0d above min2 %0d", node[1].min1, node[1].min2);

  // Absent edges may read banks that were never written, so only the keys of
  // present edges are checked for unknown values.
  a_sort_known :
  assert property (@(posedge clk) disable iff (!rst_n) sort_enable |-> !$isunknown(
      key
  ) && !$isunknown(
      sort_sign
  ))
  else $error("check unit key of a present edge unknown");
`endif

endmodule
