// =============================================================================
// dmg_lb_standin_tx.sv : stand-in transmitter with the variant A ports
// =============================================================================

`timescale 1ns / 1ps

module dmg_lb_standin_tx
  import dmg_model_pkg::*;
  import dmg_lb_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  // Line input
  input  logic                 s_line_tvalid,
  input  logic [6*LANES-1:0]   s_line_tdata,
  input  logic [1:0]           s_line_tuser,
  input  logic                 s_line_tlast,

  // APB4 slave
  input  logic                 apb_psel,
  input  logic                 apb_penable,
  input  logic                 apb_pwrite,
  input  logic [11:0]          apb_paddr,
  input  logic [31:0]          apb_pwdata,
  input  logic [3:0]           apb_pstrb,
  input  logic [2:0]           apb_pprot,
  output logic [31:0]          apb_prdata,
  output logic                 apb_pready,
  output logic                 apb_pslverr,

  // Interrupt
  output logic                 irq,

  // Hard-decision output
  output logic                 m_hard_tvalid,
  output logic [M/4-1:0]       m_hard_tdata,
  output logic [3:0]           m_hard_tuser,
  output logic                 m_hard_tlast,

  // Information input
  input  logic                 s_info_tvalid,
  output logic                 s_info_tready,
  input  logic [M/4-1:0]       s_info_tdata,
  input  logic                 s_info_tlast,

  // Coded output
  output logic                 m_coded_tvalid,
  output logic [LANES-1:0]     m_coded_tdata,
  output logic [1:0]           m_coded_tuser,
  output logic                 m_coded_tlast
);

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  dmg_lb_standin encoder = new();
  logic          ready_q;
  logic          irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoder.reset();
      ready_q        <= 1'b1;
      irq_q          <= 1'b0;
      m_coded_tvalid <= 1'b0;
      m_coded_tdata  <= '0;
      m_coded_tuser  <= '0;
      m_coded_tlast  <= 1'b0;
    end else begin
      encoder.step(s_info_tvalid === 1'b1, s_info_tdata, s_info_tlast === 1'b1,
                   apb_psel === 1'b1 && apb_penable === 1'b1, apb_pwrite === 1'b1, apb_paddr,
                   apb_pwdata, apb_pstrb);
      ready_q        <= encoder.ready;
      irq_q          <= encoder.irq();
      m_coded_tvalid <= encoder.coded_valid;
      m_coded_tdata  <= encoder.coded_data;
      m_coded_tuser  <= encoder.coded_user;
      m_coded_tlast  <= encoder.coded_last;
    end
  end

  assign s_info_tready = rst_n && ready_q;
  assign irq           = rst_n && irq_q;

  // ---------------------------------------------------------------------------
  // APB read data, settled by the falling edge of the access cycle
  // ---------------------------------------------------------------------------
  assign apb_pready = 1'b1;

  always @(negedge clk or negedge rst_n) begin
    bit error;
    apb_prdata  <= '0;
    apb_pslverr <= 1'b0;
    if (rst_n && apb_psel === 1'b1 && apb_penable === 1'b1) begin
      if (apb_pwrite === 1'b1) begin
        void'(encoder.read(int'({apb_paddr[11:2], 2'b00}), error));
        apb_pslverr <= error || apb_paddr[11:2] inside {10'h000, 10'h001, 10'h004, 10'h010,
                                                         10'h011, 10'h012, 10'h013};
      end else begin
        apb_prdata  <= encoder.read(int'({apb_paddr[11:2], 2'b00}), error);
        apb_pslverr <= error;
      end
    end
  end

  // The decoder of the transmitter is not modelled, so its output stays idle
  assign m_hard_tvalid = 1'b0;
  assign m_hard_tdata  = '0;
  assign m_hard_tuser  = '0;
  assign m_hard_tlast  = 1'b0;

endmodule
