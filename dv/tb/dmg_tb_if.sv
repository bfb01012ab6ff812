// =============================================================================
// dmg_tb_if.sv : testbench interfaces of the codec tops
// =============================================================================

`timescale 1ns / 1ps

// -----------------------------------------------------------------------------
// Clock, reset and interrupt
// -----------------------------------------------------------------------------
// rst_n is written with nonblocking assignments at clock edges, so that it
// also falls once before the first edge and gives the design a reset edge.
interface dmg_ctl_if (input logic clk);
  logic rst_n = 1'b1;
  logic irq;

  clocking drv_cb @(posedge clk);
    default input #1step output #0;
    input irq;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// Line input
// -----------------------------------------------------------------------------
interface dmg_line_if #(
  parameter int LANES = 32
) (
  input logic clk
);
  logic                 tvalid = 1'b0;
  logic [6*LANES-1:0]   tdata  = '0;
  logic [1:0]           tuser  = '0;
  logic                 tlast  = 1'b0;

  clocking drv_cb @(posedge clk);
    default input #1step output #0;
    output tvalid, tdata, tuser, tlast;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// APB4 slave port
// -----------------------------------------------------------------------------
interface dmg_apb_if (input logic clk);
  logic        psel    = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite  = 1'b0;
  logic [11:0] paddr   = '0;
  logic [31:0] pwdata  = '0;
  logic [3:0]  pstrb   = '0;
  logic [2:0]  pprot   = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking drv_cb @(posedge clk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input  prdata, pready, pslverr;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// Decoder output, soft (variant B) or hard decisions (variant A)
// -----------------------------------------------------------------------------
interface dmg_out_if #(
  parameter int WIDTH = 256
) (
  input logic clk
);
  logic             tvalid;
  logic [WIDTH-1:0] tdata;
  logic [3:0]       tuser;
  logic             tlast;

  // Quarters and beats of the position being sent, written by the latency
  // checker. Beats 0 means not yet known.
  logic [2:0]       quarters = 3'd4;
  logic [4:0]       beats    = 5'd0;
endinterface

// -----------------------------------------------------------------------------
// Information input (variant A)
// -----------------------------------------------------------------------------
interface dmg_info_if #(
  parameter int WIDTH = 64
) (
  input logic clk
);
  logic             tvalid = 1'b0;
  logic             tready;
  logic [WIDTH-1:0] tdata  = '0;
  logic             tlast  = 1'b0;

  clocking drv_cb @(posedge clk);
    default input #1step output #0;
    output tvalid, tdata, tlast;
    input  tready;
  endclocking
endinterface

// -----------------------------------------------------------------------------
// Coded output (variant A)
// -----------------------------------------------------------------------------
interface dmg_coded_if #(
  parameter int LANES = 32
) (
  input logic clk
);
  logic             tvalid;
  logic [LANES-1:0] tdata;
  logic [1:0]       tuser;
  logic             tlast;
endinterface

// -----------------------------------------------------------------------------
// Row processor issues
// -----------------------------------------------------------------------------
// Cycles with a valid issue in each row processor, counted by the probe that
// RTL builds bind into the testbench top. A netlist has no probe.
interface dmg_issue_if (input logic clk);
  bit     probed;
  longint count[2];
endinterface

// Parity columns of every position that the encoder sends, punctured beats
// included, in send order, with lanes Z and above zero. Only RTL builds of
// the encoder fill it (dmg_tb_parity_probe).
interface dmg_parity_if #(
  parameter int WIDTH = 8
);
  bit             probed;
  bit [WIDTH-1:0] column[$];
endinterface
