// =============================================================================
// dmg_mutant_miter_slotter.sv : slotter against a mutant, outputs equal
// =============================================================================

module dmg_mutant_miter_slotter
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   line_valid,
    input logic [     LINE_W-1:0] line_data,
    input logic [LINE_USER_W-1:0] line_user,
    input logic                   line_last,

    input dec_ctrl_t ctrl,
    input cfg_t      applied
);

  // Original outputs
  dec_status_t  gold_status;
  frame_start_t gold_frame_start;
  grid_t        gold_grid;
  slot_tag_t    gold_tag;
  commit_t      gold_commit;

  // Mutant outputs
  dec_status_t  mut_status;
  frame_start_t mut_frame_start;
  grid_t        mut_grid;
  slot_tag_t    mut_tag;
  commit_t      mut_commit;

  dmg_slotter u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_valid (line_valid),
      .line_data  (line_data),
      .line_user  (line_user),
      .line_last  (line_last),
      .ctrl       (ctrl),
      .applied    (applied),
      .status     (gold_status),
      .frame_start(gold_frame_start),
      .grid       (gold_grid),
      .tag        (gold_tag),
      .commit     (gold_commit)
  );

  dmg_slotter_mut u_mut (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_valid (line_valid),
      .line_data  (line_data),
      .line_user  (line_user),
      .line_last  (line_last),
      .ctrl       (ctrl),
      .applied    (applied),
      .status     (mut_status),
      .frame_start(mut_frame_start),
      .grid       (mut_grid),
      .tag        (mut_tag),
      .commit     (mut_commit)
  );

  // Reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Tags under comparison
  slot_tag_t gold_tag_cmp;
  slot_tag_t mut_tag_cmp;

  always_comb begin
    gold_tag_cmp = gold_tag;
    mut_tag_cmp  = mut_tag;
`ifdef MITER_VALID_TAG
    // First and last of invalid tags
    if (!gold_tag.valid) begin
      gold_tag_cmp.first = 1'b0;
      gold_tag_cmp.last  = 1'b0;
    end
    if (!mut_tag.valid) begin
      mut_tag_cmp.first = 1'b0;
      mut_tag_cmp.last  = 1'b0;
    end
`endif
  end

  // Every output equal after reset
  always_comb begin
    if (!init_q) begin
      a_status : assert (gold_status == mut_status);
      a_frame_start : assert (gold_frame_start == mut_frame_start);
      a_grid : assert (gold_grid == mut_grid);
      a_tag : assert (gold_tag_cmp == mut_tag_cmp);
      a_commit : assert (gold_commit == mut_commit);
    end
  end

endmodule
