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

    // Read flag of the load step, over the edges present in a lane below Z
    input  logic [EDGES-1:0] load_present,
    output logic             read_unsat,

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

  typedef struct packed {
    logic negative;
    mag_t magnitude;
  } sign_magnitude_t;

  localparam mag_t OFFSET = mag_t'(BETA);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic sign_magnitude_t old_message(input state_t stored, input edge_index_t e);
    sign_magnitude_t old;
    old.negative  = stored.sign[e];
    old.magnitude = (stored.idx == e) ? stored.min2 : stored.min1;
    return old;
  endfunction

  function automatic mag_t offset_magnitude(input mag_t magnitude);
    return (magnitude > OFFSET) ? magnitude - OFFSET : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Load step
  // ---------------------------------------------------------------------------
  state_t                      load_state;
  sign_magnitude_t [EDGES-1:0] load_q;

  assign load_state = first ? '0 : state;

  // q = lambda - r_old is one sum with a carry in: lambda + m for a stored
  // negative sign, else lambda + ~m + 1. The first flag clears m and its sign
  // after the select rather than the state before it, which takes its fan-out
  // tree off the path. Both clips are built from the low bits of q, so the
  // sign of q, the last bit of the sum, only picks one of them.
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      sign_magnitude_t old;
      logic            old_negative;
      mag_t            old_magnitude;
      q_t              addend;
      q_t              q;
      logic            above;
      logic            below;
      mag_t            positive_clip;
      mag_t            negative_clip;

      old                 = old_message(state, edge_index_t'(e));
      old_negative        = old.negative && !first;
      old_magnitude       = old.magnitude & {MAG_W{!first}};
      addend              = q_t'(old_magnitude) ^ {Q_W{!old_negative}};
      q                   = q_t'(lambda[e]) + addend + q_t'(!old_negative);
      above               = q[Q_W-2:MAG_W] != '0;
      below               = (q[Q_W-2:MAG_W] != '1) || (q[MAG_W-1:0] == '0);
      positive_clip       = q[MAG_W-1:0] | {MAG_W{above}};
      negative_clip       = (~q[MAG_W-1:0] + mag_t'(1)) | {MAG_W{below}};
      load_q[e].negative  = q[Q_W-1];
      load_q[e].magnitude = q[Q_W-1] ? negative_clip : positive_clip;
    end
  end

  // Read signs and zero posteriors
  logic [EDGES-1:0] read_negative;
  logic [EDGES-1:0] read_zero;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      read_negative[e] = lambda[e][POST_W-1];
      read_zero[e]     = lambda[e] == '0;
    end
  end

  assign read_unsat = (^(read_negative & load_present)) || ((read_zero & load_present) != '0);

  // Data registers carry no reset, the row processor qualifies them. q leaves
  // the load step as its sign and its magnitude clipped to MAG_MAX.
  sign_magnitude_t [EDGES-1:0] sort_q;
  state_t                      sort_state;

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
  mag_t [EDGES-1:0] clipped;
  logic             parity;
  logic [EDGES-1:0] sort_sign;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      negative[e] = sort_q[e].negative;
      clipped[e]  = sort_q[e].magnitude;
    end
  end

  // Sign of each new message
  assign parity    = ^(negative & sort_present);
  assign sort_sign = ({EDGES{parity}} ^ negative) & sort_present;

  // Rank order: present edges before absent ones, then the smaller magnitude,
  // then the lower edge, so exactly one edge ranks first and one second. The
  // present flags come in at the last gate of each compare.
  logic [EDGES-1:0][EDGES-1:0] ahead;
  logic [EDGES-1:0]            rank_first;
  logic [EDGES-1:0]            rank_second;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      ahead[e][e] = 1'b1;
      for (int f = e + 1; f < EDGES; f++) begin
        ahead[e][f] = !sort_present[f] || (sort_present[e] && (clipped[e] <= clipped[f]));
        ahead[f][e] = !ahead[e][f];
      end
    end
  end

  // The second edge is ahead of all but the first
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      rank_first[e] = &ahead[e];
    end
    for (int e = 0; e < EDGES; e++) begin
      rank_second[e] = !rank_first[e] && &(ahead[e] | rank_first);
    end
  end

  // The offset is taken off every magnitude beside the compares, so the
  // selects deliver min1 and min2 already offset.
  mag_t [EDGES-1:0] offset;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      offset[e] = offset_magnitude(clipped[e]);
    end
  end

  // One-hot selects of the two smallest
  mag_t sort_min1;
  mag_t sort_min2;

  always_comb begin
    sort_min1 = '0;
    sort_min2 = '0;
    for (int e = 0; e < EDGES; e++) begin
      sort_min1 |= offset[e] & {MAG_W{rank_first[e]}};
      sort_min2 |= offset[e] & {MAG_W{rank_second[e]}};
    end
  end

  // The update step takes both idx fields one-hot, so a register bit
  // selects each magnitude. An index compare there would sit in series with
  // the merge of the inverse shift, on the tightest path of the pipeline.
  logic [EDGES-1:0] sort_old_hot;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      sort_old_hot[e] = (sort_state.idx == edge_index_t'(e));
    end
  end

  mag_t             update_min1;
  mag_t             update_min2;
  logic [EDGES-1:0] update_first;
  logic [EDGES-1:0] update_sign;
  mag_t             update_old_min1;
  mag_t             update_old_min2;
  logic [EDGES-1:0] update_old_hot;
  logic [EDGES-1:0] update_old_sign;

  always_ff @(posedge clk) begin
    if (sort_enable) begin
      update_min1     <= sort_min1;
      update_min2     <= sort_min2;
      update_first    <= rank_first;
      update_sign     <= sort_sign;
      update_old_min1 <= sort_state.min1;
      update_old_min2 <= sort_state.min2;
      update_old_hot  <= sort_old_hot;
      update_old_sign <= sort_state.sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Update step
  // ---------------------------------------------------------------------------
  // r_new - r_old is one sum: a negative term enters as its ones' complement
  // with a carry of one, and both carries go into the lowest bit.
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      mag_t   magnitude;
      mag_t   old_magnitude;
      logic   old_negative;
      delta_t new_term;
      delta_t old_term;
      delta_t difference;

      magnitude     = update_first[e] ? update_min2 : update_min1;
      old_magnitude = update_old_hot[e] ? update_old_min2 : update_old_min1;
      old_negative  = update_old_sign[e];
      new_term      = delta_t'(magnitude) ^ {DELTA_W{update_sign[e]}};
      old_term      = delta_t'(old_magnitude) ^ {DELTA_W{!old_negative}};
      difference    = new_term + old_term + delta_t'(update_sign[e]) + delta_t'(!old_negative);
      delta[e]      = update_present[e] ? difference : '0;
    end
  end

  // idx back from its one-hot flag
  edge_index_t update_idx;

  always_comb begin
    update_idx = '0;
    for (int e = 0; e < EDGES; e++) begin
      update_idx |= edge_index_t'(e) & {EDGE_W{update_first[e]}};
    end
  end

  always_comb begin
    state_new      = '0;
    state_new.min1 = update_min1;
    state_new.min2 = update_min2;
    state_new.idx  = update_idx;
    state_new.sign = update_sign;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The clip sets every magnitude bit
  if (MAG_MAX != 2 ** MAG_W - 1) begin : g_clip_check
    $error("dmg_check_unit: MAG_MAX = %0d is not all ones in %0d bits", MAG_MAX, MAG_W);
  end

  // rst_n only qualifies the assertions, the unit holds no control state.
`ifndef SYNTHESIS
  logic rank_ok;

  assign rank_ok = $onehot(rank_first) && $onehot(rank_second) && (rank_first != rank_second);

  a_sort_rank :
  assert property (@(posedge clk) disable iff (!rst_n) sort_enable |-> rank_ok)
  else $error("check unit ranked %b first and %b second", rank_first, rank_second);

  a_sort_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_enable |-> (rank_second & sort_present) != '0)
  else $error("check unit sorted fewer than two present edges");

  a_update_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(sort_enable) |-> $onehot(update_first))
  else $error("check unit first edge %b not one-hot", update_first);

  a_sort_order :
  assert property (@(posedge clk) disable iff (!rst_n) sort_enable |-> sort_min1 <= sort_min2)
  else $error("check unit min1 %0d above min2 %0d", sort_min1, sort_min2);

  // Absent edges may read banks that were never written, so only the
  // magnitudes of present edges are checked for unknown values.
  logic present_known;

  always_comb begin
    present_known = !$isunknown(sort_sign);
    for (int e = 0; e < EDGES; e++) begin
      if (sort_present[e] && $isunknown(clipped[e])) begin
        present_known = 1'b0;
      end
    end
  end

  a_sort_known :
  assert property (@(posedge clk) disable iff (!rst_n) sort_enable |-> present_known)
  else $error("check unit magnitude of a present edge unknown");

  // Registers hold through a clock whose stage has no issue
  logic [$bits({sort_q, sort_state})-1:0] sort_regs;
  logic [4*MAG_W+4*EDGES-1:0] update_regs;

  assign sort_regs = {sort_q, sort_state};
  assign update_regs = {
    update_min1,
    update_min2,
    update_first,
    update_sign,
    update_old_min1,
    update_old_min2,
    update_old_hot,
    update_old_sign
  };

  a_sort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(load_enable) |-> $stable(sort_regs))
  else $error("check unit sort registers changed without an issue");

  a_update_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(sort_enable) |-> $stable(update_regs))
  else $error("check unit update registers changed without an issue");
`endif

endmodule
