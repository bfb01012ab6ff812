// =============================================================================
// dmg_reg_pkg.sv : register file event registers and internal types
// =============================================================================

package dmg_reg_pkg;
  import dmg_pkg::APB_DATA_W;

  typedef logic [APB_DATA_W-1:0] word_t;

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  // Counters, in address order
  localparam int unsigned CNT_POSITIONS  = 0;
  localparam int unsigned CNT_CORRECTED  = 1;
  localparam int unsigned CNT_UNSAT      = 2;
  localparam int unsigned CNT_CADENCE    = 3;
  localparam int unsigned CNT_RECON_DROP = 4;
  localparam int unsigned CNT_UNSAT_POS  = 5;
  localparam int unsigned CNT_ENC_LATE   = 6;
  localparam int unsigned CNT_ENC_LAST   = 7;
  localparam int unsigned CNT_SKIP       = 8;
  localparam int unsigned COUNTERS       = 9;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_REFUSED    = 0;
  localparam int unsigned IRQ_CADENCE    = 1;
  localparam int unsigned IRQ_RECON_DROP = 2;
  localparam int unsigned IRQ_UNSAT      = 3;
  localparam int unsigned IRQ_ENC_ERR    = 4;
  localparam int unsigned IRQ_DEC_TAKE   = 5;
  localparam int unsigned IRQ_W          = 6;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // APB access to the event registers
  // ---------------------------------------------------------------------------
  // One clock per completed access, from the registered decode
  typedef struct packed {
    logic                irq_status_write;  // W1C
    logic                irq_enable_write;
    logic [COUNTERS-1:0] clear;
    word_t               data;
    word_t               mask;              // PSTRB as a bit mask
    logic                refused;           // APPLY_DEC or APPLY_ENC refused
  } event_req_t;

  typedef struct packed {
    word_t [COUNTERS-1:0] count;
    logic  [IRQ_W-1:0]    irq_status;
    logic  [IRQ_W-1:0]    irq_enable;
  } event_rsp_t;

endpackage
