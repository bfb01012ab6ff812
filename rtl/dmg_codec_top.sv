// =============================================================================
// dmg_codec_top.sv : variant A top, encoder and hard-decision decoder
// =============================================================================

module dmg_codec_top
  import dmg_pkg::*;
#(
    localparam int unsigned STRB_W = APB_DATA_W / 8,
    localparam int unsigned PROT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Line input
    input logic                   s_line_tvalid,
    input logic [     LINE_W-1:0] s_line_tdata,
    input logic [LINE_USER_W-1:0] s_line_tuser,
    input logic                   s_line_tlast,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [    STRB_W-1:0] apb_pstrb,
    input  logic [    PROT_W-1:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Interrupt
    output logic irq,

    // Hard-decision output
    output logic                  m_hard_tvalid,
    output logic [      HD_W-1:0] m_hard_tdata,
    output logic [OUT_USER_W-1:0] m_hard_tuser,
    output logic                  m_hard_tlast,

    // Information input
    input  logic              s_info_tvalid,
    output logic              s_info_tready,
    input  logic [INFO_W-1:0] s_info_tdata,
    input  logic              s_info_tlast,

    // Coded output
    output logic                   m_coded_tvalid,
    output logic [    CODED_W-1:0] m_coded_tdata,
    output logic [LINE_USER_W-1:0] m_coded_tuser,
    output logic                   m_coded_tlast
);

  // ---------------------------------------------------------------------------
  // APB4 slave
  // ---------------------------------------------------------------------------
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  assign apb_req.psel    = apb_psel;
  assign apb_req.penable = apb_penable;
  assign apb_req.pwrite  = apb_pwrite;
  assign apb_req.paddr   = apb_paddr;
  assign apb_req.pwdata  = apb_pwdata;
  assign apb_req.pstrb   = apb_pstrb;
  assign apb_req.pprot   = apb_pprot;

  assign apb_prdata      = apb_rsp.prdata;
  assign apb_pready      = apb_rsp.pready;
  assign apb_pslverr     = apb_rsp.pslverr;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dec_ctrl_t      dec_ctrl;
  dec_status_t    dec_status;
  exit_stats_t    exit_stats;
  enc_ctrl_t      enc_ctrl;
  enc_status_t    enc_status;
  enc_table_req_t enc_table_req;
  enc_table_rsp_t enc_table_rsp;

  dmg_regfile #(
      .apb_req_t   (apb_req_t),
      .apb_rsp_t   (apb_rsp_t),
      .cfg_t       (cfg_t),
      .dec_ctrl_t  (dec_ctrl_t),
      .dec_status_t(dec_status_t),
      .enc_ctrl_t  (enc_ctrl_t),
      .enc_status_t(enc_status_t),
      .exit_stats_t(exit_stats_t),
      .VARIANT_A   (1'b1)
  ) u_regfile (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .dec_ctrl  (dec_ctrl),
      .dec_status(dec_status),
      .enc_ctrl  (enc_ctrl),
      .enc_status(enc_status),
      .exit_stats(exit_stats),
      .irq       (irq)
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  dmg_encoder #(
      .enc_ctrl_t  (enc_ctrl_t),
      .enc_status_t(enc_status_t),
      .enc_req_t   (enc_table_req_t),
      .enc_rsp_t   (enc_table_rsp_t),
      .enc_cut_t   (enc_cut_t),
      .enc_take_t  (enc_take_t),
      .enc_input_t (enc_input_t)
  ) u_encoder (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_info_tvalid (s_info_tvalid),
      .s_info_tready (s_info_tready),
      .s_info_tdata  (s_info_tdata),
      .s_info_tlast  (s_info_tlast),
      .ctrl          (enc_ctrl),
      .status        (enc_status),
      .table_req     (enc_table_req),
      .table_rsp     (enc_table_rsp),
      .m_coded_tvalid(m_coded_tvalid),
      .m_coded_tdata (m_coded_tdata),
      .m_coded_tuser (m_coded_tuser),
      .m_coded_tlast (m_coded_tlast)
  );

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  dmg_decoder_core #(
      .cfg_t       (cfg_t),
      .dec_ctrl_t  (dec_ctrl_t),
      .dec_status_t(dec_status_t),
      .exit_stats_t(exit_stats_t),
      .enc_req_t   (enc_table_req_t),
      .enc_rsp_t   (enc_table_rsp_t),
      .VARIANT_A   (1'b1)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_valid(s_line_tvalid),
      .line_data (s_line_tdata),
      .line_user (s_line_tuser),
      .line_last (s_line_tlast),
      .ctrl      (dec_ctrl),
      .status    (dec_status),
      .stats     (exit_stats),
      .enc_req   (enc_table_req),
      .enc_rsp   (enc_table_rsp),
      .m_tvalid  (m_hard_tvalid),
      .m_tdata   (m_hard_tdata),
      .m_tuser   (m_hard_tuser),
      .m_tlast   (m_hard_tlast)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq && !m_hard_tvalid && !m_coded_tvalid && !s_info_tready)
  else $error("irq, an output valid or s_info_tready high during reset");

  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> (apb_prdata == '0) && !apb_pslverr)
  else $error("APB response during reset");

  a_apb_no_wait :
  assert property (@(posedge clk) apb_pready)
  else $error("APB PREADY low");
`endif

endmodule
