// =============================================================================
// dmg_mutant_miter_47.sv : encoder input against its mutant 47, outputs equal
// =============================================================================

module dmg_mutant_miter_47
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              s_info_tvalid,
    input logic [INFO_W-1:0] s_info_tdata,
    input logic              s_info_tlast,

    input logic           enable,
    input logic           pending_valid,
    input logic [L_W-1:0] set_l,
    input logic [J_W-1:0] set_j,
    input logic [Z_W-1:0] set_z,

    input enc_check_t check,
    input enc_cut_t   cut
);

  // Original outputs
  logic       gold_s_info_tready;
  enc_take_t  gold_taken;
  enc_input_t gold_status;

  // Mutant outputs
  logic       mut_s_info_tready;
  enc_take_t  mut_taken;
  enc_input_t mut_status;

  dmg_enc_input u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(gold_s_info_tready),
      .s_info_tdata (s_info_tdata),
      .s_info_tlast (s_info_tlast),
      .enable       (enable),
      .pending_valid(pending_valid),
      .set_l        (set_l),
      .set_j        (set_j),
      .set_z        (set_z),
      .check        (check),
      .cut          (cut),
      .taken        (gold_taken),
      .status       (gold_status)
  );

  dmg_enc_input_mut u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_info_tvalid(s_info_tvalid),
      .s_info_tready(mut_s_info_tready),
      .s_info_tdata (s_info_tdata),
      .s_info_tlast (s_info_tlast),
      .enable       (enable),
      .pending_valid(pending_valid),
      .set_l        (set_l),
      .set_j        (set_j),
      .set_z        (set_z),
      .check        (check),
      .cut          (cut),
      .taken        (mut_taken),
      .status       (mut_status)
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

  // Beat buffer data has no reset, so both copies start with the same data
  for (genvar n = 0; n < INFO_BUFFER; n++) begin : g_slot
    always_comb begin
      if (init_q) begin
        assume (u_gold.g_slot[n].data_q == u_mut.g_slot[n].data_q);
      end
    end
  end

  // Every output equal after reset
  always_comb begin
    if (!init_q) begin
      a_s_info_tready : assert (gold_s_info_tready == mut_s_info_tready);
      a_taken : assert (gold_taken == mut_taken);
      a_status : assert (gold_status == mut_status);
    end
  end

endmodule
