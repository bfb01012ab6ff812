// =============================================================================
// dmg_mutant_check_69.sv : encoder period update that mutant 69 widens
// =============================================================================

module dmg_mutant_check_69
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

  logic                   s_info_tready;
  enc_status_t            status;
  enc_table_req_t         table_req;
  logic                   m_coded_tvalid;
  logic [    CODED_W-1:0] m_coded_tdata;
  logic [LINE_USER_W-1:0] m_coded_tuser;
  logic                   m_coded_tlast;

  dmg_encoder u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (ctrl),
      .status        (status),
      .table_req     (table_req),
      .table_rsp     (table_rsp),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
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

  // At a wrap where exactly one of active_q and first_q is set, the mutant
  // loads period_q from send_p_q and the original keeps it, so the two agree
  // when period_q already equals send_p_q
  always_comb begin
    if (!init_q && rst_n && u_gold.wrap && (u_gold.active_q != u_gold.first_q)) begin
      a_period : assert (u_gold.period_q == u_gold.send_p_q);
    end
  end

endmodule
