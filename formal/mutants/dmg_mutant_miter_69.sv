// =============================================================================
// dmg_mutant_miter_69.sv : encoder against its mutant 69, outputs equal
// =============================================================================

module dmg_mutant_miter_69
  import dmg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              s_info_tvalid,
    input logic [INFO_W-1:0] s_info_tdata,
    input logic              s_info_tlast,

    input enc_ctrl_t      ctrl,
    input enc_table_rsp_t table_rsp
);

  // Original outputs
  logic                   gold_s_info_tready;
  enc_status_t            gold_status;
  enc_table_req_t         gold_table_req;
  logic                   gold_m_coded_tvalid;
  logic [    CODED_W-1:0] gold_m_coded_tdata;
  logic [LINE_USER_W-1:0] gold_m_coded_tuser;
  logic                   gold_m_coded_tlast;

  // Mutant outputs
  logic                   mut_s_info_tready;
  enc_status_t            mut_status;
  enc_table_req_t         mut_table_req;
  logic                   mut_m_coded_tvalid;
  logic [    CODED_W-1:0] mut_m_coded_tdata;
  logic [LINE_USER_W-1:0] mut_m_coded_tuser;
  logic                   mut_m_coded_tlast;

  dmg_encoder u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (gold_s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (ctrl),
      .status        (gold_status),
      .table_req     (gold_table_req),
      .table_rsp     (table_rsp),
      .m_coded_tvalid(gold_m_coded_tvalid),
      .m_coded_tdata (gold_m_coded_tdata),
      .m_coded_tuser (gold_m_coded_tuser),
      .m_coded_tlast (gold_m_coded_tlast)
  );

  dmg_encoder_mut u_mut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (mut_s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (ctrl),
      .status        (mut_status),
      .table_req     (mut_table_req),
      .table_rsp     (table_rsp),
      .m_coded_tvalid(mut_m_coded_tvalid),
      .m_coded_tdata (mut_m_coded_tdata),
      .m_coded_tuser (mut_m_coded_tuser),
      .m_coded_tlast (mut_m_coded_tlast)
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
      assume (u_gold.info_q == u_mut.info_q);
      assume (u_gold.operand_q == u_mut.operand_q);
      assume (u_gold.sigma_q == u_mut.sigma_q);
      assume (u_gold.parity_q == u_mut.parity_q);
      assume (u_gold.ahead_q == u_mut.ahead_q);
      assume (u_gold.out_beat_q == u_mut.out_beat_q);
      assume (u_gold.u_input.stage_data_q == u_mut.u_input.stage_data_q);
    end
  end

  for (genvar n = 0; n < INFO_BUFFER; n++) begin : g_slot
    always_comb begin
      if (init_q) begin
        assume (u_gold.u_input.g_slot[n].data_q == u_mut.u_input.g_slot[n].data_q);
      end
    end
  end

  // Every output equal after reset
  always_comb begin
    if (!init_q) begin
      a_s_info_tready : assert (gold_s_info_tready == mut_s_info_tready);
      a_status : assert (gold_status == mut_status);
      a_table_req : assert (gold_table_req == mut_table_req);
      a_m_coded_tvalid : assert (gold_m_coded_tvalid == mut_m_coded_tvalid);
      a_m_coded_tdata : assert (gold_m_coded_tdata == mut_m_coded_tdata);
      a_m_coded_tuser : assert (gold_m_coded_tuser == mut_m_coded_tuser);
      a_m_coded_tlast : assert (gold_m_coded_tlast == mut_m_coded_tlast);
    end
  end

endmodule
