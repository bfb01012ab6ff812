// =============================================================================
// dmg_mutant_miter_57.sv : exit unit against its mutant 57, outputs equal
// =============================================================================

module dmg_mutant_miter_57
  import dmg_pkg::*;
#(
`ifdef MITER_VARIANT_A
    parameter  bit          VARIANT_A = 1'b1,
`else
    parameter  bit          VARIANT_A = 1'b0,
`endif
    localparam int unsigned DATA_W    = VARIANT_A ? HD_W : SOFT_W
) (
    input logic clk,
    input logic rst_n,

    input grid_t           grid,
    input logic  [P_W-1:0] period,

    input exit_req_t    req,
    input position_t    exit_data,
    input commit_t      commit,
    input query_edges_t query_edges
);

  // Original outputs
  logic        [    BANK_W-1:0] gold_exit_bank;
  exit_req_t                    gold_query;
  logic                         gold_m_tvalid;
  logic        [    DATA_W-1:0] gold_m_tdata;
  logic        [OUT_USER_W-1:0] gold_m_tuser;
  logic                         gold_m_tlast;
  exit_stats_t                  gold_stats;

  // Mutant outputs
  logic        [    BANK_W-1:0] mut_exit_bank;
  exit_req_t                    mut_query;
  logic                         mut_m_tvalid;
  logic        [    DATA_W-1:0] mut_m_tdata;
  logic        [OUT_USER_W-1:0] mut_m_tuser;
  logic                         mut_m_tlast;
  exit_stats_t                  mut_stats;

  dmg_exit #(
      .VARIANT_A(VARIANT_A)
  ) u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .grid       (grid),
      .period     (period),
      .req        (req),
      .exit_bank  (gold_exit_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (gold_query),
      .query_edges(query_edges),
      .m_tvalid   (gold_m_tvalid),
      .m_tdata    (gold_m_tdata),
      .m_tuser    (gold_m_tuser),
      .m_tlast    (gold_m_tlast),
      .stats      (gold_stats)
  );

  dmg_exit_mut #(
      .VARIANT_A(VARIANT_A)
  ) u_mut (
      .clk        (clk),
      .rst_n      (rst_n),
      .grid       (grid),
      .period     (period),
      .req        (req),
      .exit_bank  (mut_exit_bank),
      .exit_data  (exit_data),
      .commit     (commit),
      .query      (mut_query),
      .query_edges(query_edges),
      .m_tvalid   (mut_m_tvalid),
      .m_tdata    (mut_m_tdata),
      .m_tuser    (mut_m_tuser),
      .m_tlast    (mut_m_tlast),
      .stats      (mut_stats)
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

  // Data registers without a reset start equal in both copies, as in the one
  // circuit, and their value is left free
  always_comb begin
    if (init_q) begin
      assume (u_gold.tdata_q == u_mut.tdata_q);
      assume (u_gold.u_syndrome.hist_q == u_mut.u_syndrome.hist_q);
      assume (u_gold.u_syndrome.edges_q == u_mut.u_syndrome.edges_q);
      assume (u_gold.u_syndrome.quarter_q == u_mut.u_syndrome.quarter_q);
      assume (u_gold.u_syndrome.amount_copy_q == u_mut.u_syndrome.amount_copy_q);
      assume (u_gold.u_syndrome.syndrome_q == u_mut.u_syndrome.syndrome_q);
      assume (u_gold.u_syndrome.corr_group_q == u_mut.u_syndrome.corr_group_q);
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_chan
    always_comb begin
      if (init_q) begin
        assume (u_gold.u_syndrome.chan_q[b] == u_mut.u_syndrome.chan_q[b]);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    always_comb begin
      if (init_q) begin
`ifdef MITER_VARIANT_A
        assume (u_gold.u_syndrome.g_hard_store.hard_q[b] == u_mut.u_syndrome.g_hard_store.hard_q[b]);
`else
        assume (u_gold.u_syndrome.g_soft_store.post_q[b] == u_mut.u_syndrome.g_soft_store.post_q[b]);
`endif
      end
    end
  end

  // Every output equal after reset
  always_comb begin
    if (!init_q) begin
      a_exit_bank : assert (gold_exit_bank == mut_exit_bank);
      a_query : assert (gold_query == mut_query);
      a_m_tvalid : assert (gold_m_tvalid == mut_m_tvalid);
      a_m_tdata : assert (gold_m_tdata == mut_m_tdata);
      a_m_tuser : assert (gold_m_tuser == mut_m_tuser);
      a_m_tlast : assert (gold_m_tlast == mut_m_tlast);
      a_stats : assert (gold_stats == mut_stats);
    end
  end

endmodule
