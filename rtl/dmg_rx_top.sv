// =============================================================================
// dmg_rx_top.sv : variant B top, decoder with soft output
// =============================================================================

module dmg_rx_top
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

    // Soft output
    output logic                  m_soft_tvalid,
    output logic [    SOFT_W-1:0] m_soft_tdata,
    output logic [OUT_USER_W-1:0] m_soft_tuser,
    output logic                  m_soft_tlast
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
  dec_ctrl_t   dec_ctrl;
  dec_status_t dec_status;
  exit_stats_t exit_stats;

  // The encoder side of the register file and the code table is unused in
  // variant B
  /* verilator lint_off UNUSEDSIGNAL */
  enc_ctrl_t      enc_ctrl;
  enc_table_rsp_t enc_table_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  dmg_regfile #(
      .apb_req_t   (apb_req_t),
      .apb_rsp_t   (apb_rsp_t),
      .cfg_t       (cfg_t),
      .dec_ctrl_t  (dec_ctrl_t),
      .dec_status_t(dec_status_t),
      .enc_ctrl_t  (enc_ctrl_t),
      .enc_status_t(enc_status_t),
      .exit_stats_t(exit_stats_t),
      .VARIANT_A   (1'b0)
  ) u_regfile (
      .clk       (clk),
      .rst_n     (rst_n),
      .apb_req   (apb_req),
      .apb_rsp   (apb_rsp),
      .dec_ctrl  (dec_ctrl),
      .dec_status(dec_status),
      .enc_ctrl  (enc_ctrl),
      .enc_status('0),
      .exit_stats(exit_stats),
      .irq       (irq)
  );

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  dmg_decoder_core #(
      .cfg_t       (cfg_t),
      .dec_ctrl_t  (dec_ctrl_t),
      .dec_status_t(dec_status_t),
      .exit_stats_t(exit_stats_t),
      .VARIANT_A   (1'b0)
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
      .enc_req   ('0),
      .enc_rsp   (enc_table_rsp),
      .m_tvalid  (m_soft_tvalid),
      .m_tdata   (m_soft_tdata),
      .m_tuser   (m_soft_tuser),
      .m_tlast   (m_soft_tlast)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq && !m_soft_tvalid)
  else $error("irq or soft output valid during reset");

  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> (apb_prdata == '0) && !apb_pslverr)
  else $error("APB response during reset");

  a_apb_no_wait :
  assert property (@(posedge clk) apb_pready)
  else $error("APB PREADY low");
`endif

endmodule
