// =============================================================================
// dmg_events_tb.sv : event cycles of registers and irq at the ports
// =============================================================================

module dmg_events_tb;
  import dmg_pkg::*;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam int CLOCK_PERIOD = 10;
  localparam int PASSES = 8;
  localparam int REPORT_MAX = 20;

  // ---------------------------------------------------------------------------
  // Register map (Deming-LDPC Interface, section 3.2)
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam addr_t ADDR_COMMAND      = 12'h00C;
  localparam addr_t ADDR_STATUS       = 12'h010;
  localparam addr_t ADDR_IRQ_STATUS   = 12'h014;
  localparam addr_t ADDR_IRQ_ENABLE   = 12'h018;
  localparam addr_t ADDR_CFG_W        = 12'h020;
  localparam addr_t ADDR_CFG_I        = 12'h024;
  localparam addr_t ADDR_CFG_P        = 12'h028;
  localparam addr_t ADDR_CFG_L        = 12'h02C;
  localparam addr_t ADDR_CFG_T        = 12'h030;
  localparam addr_t ADDR_CFG_J        = 12'h034;
  localparam addr_t ADDR_CFG_Z        = 12'h038;
  localparam addr_t ADDR_CFG_ES       = 12'h03C;
  localparam addr_t ADDR_DEC_ACTIVE   = 12'h040;
  localparam addr_t ADDR_DEC_ACTIVE_L = 12'h044;
  localparam addr_t ADDR_COUNTERS     = 12'h080;

  // Registers of the expected model
  localparam int R_STATUS       = 0;
  localparam int R_IRQ_STATUS   = 1;
  localparam int R_IRQ_ENABLE   = 2;
  localparam int R_DEC_ACTIVE   = 3;
  localparam int R_DEC_ACTIVE_L = 4;
  localparam int R_CFG_W        = 5;
  localparam int R_CFG_I        = 6;
  localparam int R_CFG_P        = 7;
  localparam int R_CFG_L        = 8;
  localparam int R_CFG_T        = 9;
  localparam int R_CFG_J        = 10;
  localparam int R_CFG_Z        = 11;
  localparam int R_CFG_ES       = 12;
  localparam int R_COUNTERS     = 13;
  localparam int COUNTERS       = 9;
  localparam int REGS           = R_COUNTERS + COUNTERS;

  // Counters, in address order
  localparam int CNT_POSITIONS  = 0;
  localparam int CNT_CORRECTED  = 1;
  localparam int CNT_UNSAT      = 2;
  localparam int CNT_CADENCE    = 3;
  localparam int CNT_RECON_DROP = 4;
  localparam int CNT_UNSAT_POS  = 5;
  localparam int CNT_SKIP       = 8;

  // IRQ_STATUS bits
  localparam int IRQ_REFUSED    = 0;
  localparam int IRQ_CADENCE    = 1;
  localparam int IRQ_RECON_DROP = 2;
  localparam int IRQ_UNSAT      = 3;
  localparam int IRQ_DEC_TAKE   = 5;
  localparam word_t IRQ_BITS    = 32'h3F;

  // STATUS bits
  localparam int ST_PENDING     = 8;
  localparam int ST_IDLE        = 10;
  localparam int ST_WAIT        = 11;

  // ES in DEC_ACTIVE
  localparam int ACTIVE_ES      = 15;

  // Delays of the Deming-LDPC Interface, section 4.6
  localparam int DELAY_LINE_FLAG  = 2;
  localparam int DELAY_LINE_COUNT = 3;
  localparam int DELAY_IDLE       = 1;
  localparam int DELAY_OUT_FLAG   = 1;
  localparam int DELAY_OUT_COUNT  = 2;
  localparam int DELAY_ACCESS     = 1;

  // The slotter presents a line event to the register file one cycle after
  // its reference, and the decoder presents a skip with the cadence error of
  // the same reference.
  localparam int STATUS_LAG       = 1;

  // Events, in the order in which changes that land in one cycle apply
  localparam int K_WRITE    = 0;
  localparam int K_TAKE     = 1;
  localparam int K_APPLY    = 2;
  localparam int K_IDLE     = 3;
  localparam int K_ACCEPT   = 4;
  localparam int K_CAD_IRQ  = 5;
  localparam int K_CAD_CNT  = 6;
  localparam int K_DROP_IRQ = 7;
  localparam int K_DROP_CNT = 8;
  localparam int K_POS_IRQ  = 9;
  localparam int K_POS_CNT  = 10;
  localparam int K_SKIP_CNT = 11;
  localparam int KINDS      = 12;

  // Scenario sets and frame lengths
  localparam int P1 = 17;
  localparam int L1 = 16;
  localparam int P3 = 19;
  localparam int L3 = 20;
  localparam int WS = 4;
  localparam int L_MAX_USED = 20;

  // Every frame here runs at the reset J
  localparam int TAIL_COUNT = int'(tails(J_W'(J_MAX)));

  // CNT_SKIP is preset close to saturation in every fourth pass
  localparam word_t SKIP_BASE = 32'hFFFF_FFF6;
  // verilog_format: on

  typedef struct {
    int w;
    int i;
    int p;
    int l;
    int t;
    int j;
    int z;
    int es;
  } set_t;

  typedef struct {
    int    land;
    int    kind;
    word_t a;
    word_t b;
    word_t c;
  } change_t;

  typedef struct {
    int    access;
    bit    write;
    int    reg_index;
    addr_t addr;
    word_t data;
  } access_t;

  typedef struct {
    int    cycle;
    int    reg_index;
    word_t data;
  } read_t;

  typedef struct {
    int cycle;
    int user;
    bit tail;
    int post[2*M];
  } position_out_t;

  typedef word_t regs_t[REGS];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   s_line_tvalid;
  logic [     LINE_W-1:0] s_line_tdata;
  logic [LINE_USER_W-1:0] s_line_tuser;
  logic                   s_line_tlast;
  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic [ APB_ADDR_W-1:0] apb_paddr;
  logic [ APB_DATA_W-1:0] apb_pwdata;
  logic [            3:0] apb_pstrb;
  logic [            2:0] apb_pprot;
  logic [ APB_DATA_W-1:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;
  logic                   irq;
  logic                   m_soft_tvalid;
  logic [     SOFT_W-1:0] m_soft_tdata;
  logic [ OUT_USER_W-1:0] m_soft_tuser;
  logic                   m_soft_tlast;

  dmg_rx_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_line_tvalid(s_line_tvalid),
      .s_line_tdata (s_line_tdata),
      .s_line_tuser (s_line_tuser),
      .s_line_tlast (s_line_tlast),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq),
      .m_soft_tvalid(m_soft_tvalid),
      .m_soft_tdata (m_soft_tdata),
      .m_soft_tuser (m_soft_tuser),
      .m_soft_tlast (m_soft_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  int cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Skips at the register file
  // ---------------------------------------------------------------------------
  // Skips are forced onto the status input of the register file, so the test
  // does not depend on early stopping in the decoder. Every other field
  // passes through from the decoder.
  logic        [SKIP_W-1:0] skip_now;
  dec_status_t              status_forced;

  always_comb begin
    status_forced         = dut.dec_status;
    status_forced.skipped = skip_now;
  end

  initial force dut.u_regfile.dec_status = status_forced;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned passed;
  int unsigned failed;
  int          pass;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_MAX) begin
        $error("pass %0d: %s", pass, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario of one pass
  // ---------------------------------------------------------------------------
  int                         start;
  int                         finish;
  int                         frame1_start;
  int                         drop1;
  int                         drop2;
  int                         idle1;
  int                         frame3_start;
  int                         idle3;
  word_t                      skip_base;

  logic                       line_valid     [int];
  logic                       line_sof       [int];
  logic                       line_last      [int];
  logic          [LINE_W-1:0] line_data      [int];

  int                         committed      [    2] [L_MAX_USED] [2*M];
  int                         cadence        [    $];
  int                         skip_at        [int];
  bit                         cadence_seen   [int];
  int                         expected_out   [    $];

  change_t                    changes        [    $];
  access_t                    accesses       [    $];
  bit                         busy           [int];
  read_t                      reads          [    $];
  bit                         irq_seen       [int];
  position_out_t              outputs        [    $];

  bit                         hit_at         [KINDS] [      REGS];
  bit                         hit_before     [KINDS] [      REGS];
  bit                         codes_seen     [   16];
  bit                         skip_full_read;

  // Registers that an event kind changes, and the bits that show it
  function automatic word_t affected(input int kind, input int reg_index);
    case (kind)
      K_CAD_IRQ:  return (reg_index == R_IRQ_STATUS) ? (32'h1 << IRQ_CADENCE) : '0;
      K_CAD_CNT:  return (reg_index == R_COUNTERS + CNT_CADENCE) ? '1 : '0;
      K_ACCEPT:   return (reg_index == R_STATUS) ? (32'h1 << ST_IDLE) : '0;
      K_TAKE: begin
        case (reg_index)
          R_STATUS:       return 32'h1 << ST_PENDING;
          R_IRQ_STATUS:   return 32'h1 << IRQ_DEC_TAKE;
          R_DEC_ACTIVE:   return '1;
          R_DEC_ACTIVE_L: return '1;
          default:        return '0;
        endcase
      end
      K_DROP_IRQ: begin
        case (reg_index)
          R_IRQ_STATUS: return 32'h1 << IRQ_RECON_DROP;
          R_STATUS:     return 32'h1 << ST_WAIT;
          default:      return '0;
        endcase
      end
      K_DROP_CNT: return (reg_index == R_COUNTERS + CNT_RECON_DROP) ? '1 : '0;
      K_SKIP_CNT: return (reg_index == R_COUNTERS + CNT_SKIP) ? '1 : '0;
      K_IDLE:     return (reg_index == R_STATUS) ? ((32'h1 << ST_IDLE) | (32'h1 << ST_WAIT)) : '0;
      K_POS_IRQ:  return (reg_index == R_IRQ_STATUS) ? (32'h1 << IRQ_UNSAT) : '0;
      K_POS_CNT: begin
        case (reg_index)
          R_COUNTERS + CNT_POSITIONS: return '1;
          R_COUNTERS + CNT_CORRECTED: return '1;
          R_COUNTERS + CNT_UNSAT:     return '1;
          R_COUNTERS + CNT_UNSAT_POS: return '1;
          default:                    return '0;
        endcase
      end
      default:    return '0;
    endcase
  endfunction

  function automatic int delay_of(input int kind);
    case (kind)
      K_CAD_IRQ, K_TAKE, K_ACCEPT, K_DROP_IRQ: return DELAY_LINE_FLAG;
      K_CAD_CNT, K_DROP_CNT, K_SKIP_CNT:       return DELAY_LINE_COUNT;
      K_IDLE:                                  return DELAY_IDLE;
      K_POS_IRQ:                               return DELAY_OUT_FLAG;
      K_POS_CNT:                               return DELAY_OUT_COUNT;
      default:                                 return DELAY_ACCESS;
    endcase
  endfunction

  function automatic addr_t address_of(input int reg_index);
    case (reg_index)
      R_STATUS:       return ADDR_STATUS;
      R_IRQ_STATUS:   return ADDR_IRQ_STATUS;
      R_IRQ_ENABLE:   return ADDR_IRQ_ENABLE;
      R_DEC_ACTIVE:   return ADDR_DEC_ACTIVE;
      R_DEC_ACTIVE_L: return ADDR_DEC_ACTIVE_L;
      R_CFG_W:        return ADDR_CFG_W;
      R_CFG_I:        return ADDR_CFG_I;
      R_CFG_P:        return ADDR_CFG_P;
      R_CFG_L:        return ADDR_CFG_L;
      R_CFG_T:        return ADDR_CFG_T;
      R_CFG_J:        return ADDR_CFG_J;
      R_CFG_Z:        return ADDR_CFG_Z;
      R_CFG_ES:       return ADDR_CFG_ES;
      default:        return ADDR_COUNTERS + addr_t'(4 * (reg_index - R_COUNTERS));
    endcase
  endfunction

  function automatic void add_change(input int kind, input int reference, input word_t a = '0,
                                     input word_t b = '0, input word_t c = '0);
    change_t change;
    change.land = reference + delay_of(kind);
    change.kind = kind;
    change.a    = a;
    change.b    = b;
    change.c    = c;
    changes.push_back(change);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus schedule
  // ---------------------------------------------------------------------------
  // An access holds the bus in its setup cycle and its access cycle.
  function automatic bit bus_free(input int access);
    return !busy.exists(access - 1) && !busy.exists(access) && (access - 1 > start);
  endfunction

  function automatic void place(input int access, input bit write, input int reg_index,
                                input addr_t addr, input word_t data);
    access_t entry;
    entry.access    = access;
    entry.write     = write;
    entry.reg_index = reg_index;
    entry.addr      = addr;
    entry.data      = data;
    accesses.push_back(entry);
    busy[access-1] = 1'b1;
    busy[access]   = 1'b1;
  endfunction

  function automatic bit write_at(input int access, input addr_t addr, input word_t data);
    if (!bus_free(access)) begin
      return 1'b0;
    end
    place(access, 1'b1, -1, addr, data);
    return 1'b1;
  endfunction

  function automatic void must_write(input int access, input addr_t addr, input word_t data);
    check(write_at(access, addr, data), $sformatf("write %h at cycle %0d not placed", addr, access
          ));
  endfunction

  function automatic void must_read(input int access, input int reg_index);
    if (bus_free(access)) begin
      place(access, 1'b0, reg_index, address_of(reg_index), '0);
    end else begin
      check(1'b0, $sformatf("read of %h at cycle %0d not placed", address_of(reg_index), access));
    end
  endfunction

  // Probe of one event: a read of one of its registers in the cycle before it
  // lands or in the cycle it lands. IRQ_STATUS bits are cleared first, so the
  // setting is seen.
  function automatic void probe(input int kind, input int land, input int occurrence);
    int registers [$];
    int reg_index;
    int access;
    int irq_bit;

    for (int r = 0; r < REGS; r++) begin
      if (affected(kind, r) != '0) begin
        registers.push_back(r);
      end
    end
    reg_index = registers[(pass / 2 + occurrence) % registers.size()];
    access    = land - 1 + (pass % 2);
    if (!bus_free(access)) begin
      return;
    end

    if (reg_index == R_IRQ_STATUS) begin
      if (!bus_free(land - 4)) begin
        return;
      end
      place(land - 4, 1'b1, -1, ADDR_IRQ_STATUS, affected(kind, reg_index));
    end
    place(access, 1'b0, reg_index, address_of(reg_index), '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Line schedule
  // ---------------------------------------------------------------------------
  function automatic void put_beat(input int at, input bit sof, input bit last,
                                   input logic [LINE_W-1:0] data);
    line_valid[at] = 1'b1;
    line_sof[at]   = sof;
    line_last[at]  = last;
    line_data[at]  = data;
  endfunction

  function automatic logic [LLR_W-1:0] llr_draw(input bit noisy);
    return noisy ? LLR_W'($urandom_range(0, (1 << LLR_W) - 1)) : LLR_W'(10);
  endfunction

  // Every beat of a frame, with the committed LLRs
  function automatic void put_frame(input int frame, input int first, input int period,
                                    input int length, input bit noisy);
    for (int t = 0; t < length; t++) begin
      bit tail;
      tail = (t >= length - TAIL_COUNT);
      for (int k = (tail ? TAIL_BEAT : 0); k < BEATS; k++) begin
        logic [LINE_W-1:0] data;
        for (int lane = 0; lane < LANES; lane++) begin
          logic [LLR_W-1:0] llr;
          llr = llr_draw(noisy);
          data[lane*LLR_W+:LLR_W] = llr;
          committed[frame][t][k*LANES+lane] = $signed(llr);
        end
        put_beat(first + t * period + k, (t == 0) && (k == 0),
                 (t == length - 1) && (k == BEATS - 1), data);
      end
    end
  endfunction

  function automatic void zero_beat(input int frame, input int t, input int k);
    for (int lane = 0; lane < LANES; lane++) begin
      committed[frame][t][k*LANES+lane] = 0;
    end
  endfunction

  function automatic int output_cycle(input int first, input int period, input int length,
                                      input int t);
    return first + (t + WS + 2) * period + ((t >= length - TAIL_COUNT) ? TAIL_BEAT : 0);
  endfunction

  // First failed rule of the Codec Specification, section 9.2
  function automatic int apply_code(input set_t set);
    int s;
    s = (set.w > D) ? set.w : D;
    if (set.w < 4 || set.w > 8) return 1;
    if (set.i < 1 || set.i > 8) return 2;
    if (set.p < 8 || set.p > 255) return 3;
    if (set.l < 16 || set.l > 512) return 4;
    if (set.t < 1 || set.t > 4) return 5;
    if ((set.i - 1) * s + set.w > set.p) return 6;
    if ((set.i - 1) * s + D > set.p - 1) return 7;
    if (set.j < 3 || set.j > 4) return 8;
    if (!(set.z inside {M / 4, M / 2, 3 * M / 4, M})) return 9;
    for (int e = 0; e < set.t; e++) begin
      for (int j = 0; j < set.j; j++) begin
        for (int c = 0; c < 2; c++) begin
          if (int'(SHIPPED_TABLE[e][j][c]) >= set.z) return 10;
        end
      end
    end
    if (16 * set.z / M > set.p) return 11;
    return 0;
  endfunction

  function automatic void build_pass();
    int t;
    int occurrence[KINDS];

    line_valid.delete();
    line_sof.delete();
    line_last.delete();
    line_data.delete();
    changes.delete();
    accesses.delete();
    busy.delete();
    reads.delete();
    irq_seen.delete();
    outputs.delete();
    cadence.delete();
    skip_at.delete();
    cadence_seen.delete();
    expected_out.delete();
    for (int f = 0; f < 2; f++) begin
      for (int t = 0; t < L_MAX_USED; t++) begin
        for (int b = 0; b < 2 * M; b++) committed[f][t][b] = 0;
      end
    end
    foreach (occurrence[k]) occurrence[k] = 0;

    skip_base    = (pass % 4 == 3) ? SKIP_BASE : '0;
    frame1_start = start + 60;
    drop1        = frame1_start + L1 * P1;
    drop2        = drop1 + 5 * P1;
    idle1        = frame1_start + (L1 - 1 + WS + 3) * P1;
    frame3_start = idle1 + 10;
    idle3        = frame3_start + (L3 - 1 + WS + 3) * P3;
    finish       = idle3 + 30;

    // Frame 1 of noisy LLRs at P1, with cadence errors
    put_frame(0, frame1_start, P1, L1, 1'b1);
    line_valid.delete(frame1_start + 2 * P1 + 5);
    zero_beat(0, 2, 5);
    cadence.push_back(frame1_start + 2 * P1 + 5);
    put_beat(frame1_start + 4 * P1 + 16, 1'b0, 1'b0, '1);
    cadence.push_back(frame1_start + 4 * P1 + 16);
    line_last[frame1_start+6*P1+15] = 1'b1;
    cadence.push_back(frame1_start + 6 * P1 + 15);
    line_sof[frame1_start+8*P1+9] = 1'b1;
    zero_beat(0, 8, 9);
    cadence.push_back(frame1_start + 8 * P1 + 9);
    put_beat(frame1_start + 14 * P1 + 3, 1'b0, 1'b0, '0);
    cadence.push_back(frame1_start + 14 * P1 + 3);

    // Frame 2 meets a P change and is dropped, and its second start of frame
    // is dropped while the decoder waits
    for (int k = 0; k < 6 * P1; k++) begin
      if (k % P1 < BEATS) begin
        put_beat(drop1 + k, (k == 0) || (k == 5 * P1), 1'b0, LINE_W'($urandom()));
      end
    end

    // Frame 3 of clean LLRs at P3, with cadence errors and a stray beat
    put_frame(1, frame3_start, P3, L3, 1'b0);
    line_sof[frame3_start+P3+3] = 1'b1;
    zero_beat(1, 1, 3);
    cadence.push_back(frame3_start + P3 + 3);
    line_last[frame3_start+(L3-1)*P3+15] = 1'b0;
    cadence.push_back(frame3_start + (L3 - 1) * P3 + 15);
    put_beat(frame3_start + (L3 + 1) * P3 + 5, 1'b0, 1'b0, '0);
    cadence.push_back(frame3_start + (L3 + 1) * P3 + 5);

    // Line events of the Deming-LDPC Interface, section 4.6
    add_change(K_TAKE, frame1_start);
    add_change(K_ACCEPT, frame1_start);
    add_change(K_DROP_IRQ, drop1, 1);
    add_change(K_DROP_CNT, drop1);
    add_change(K_DROP_CNT, drop2);
    add_change(K_DROP_IRQ, drop2, 0);
    add_change(K_IDLE, idle1);
    add_change(K_TAKE, frame3_start);
    add_change(K_ACCEPT, frame3_start);
    add_change(K_IDLE, idle3);
    foreach (cadence[n]) begin
      add_change(K_CAD_IRQ, cadence[n]);
      add_change(K_CAD_CNT, cadence[n]);
    end

    // Skips by line reference: with every other cadence error, alone, and
    // back to back. Every fourth pass starts CNT_SKIP at SKIP_BASE, which the
    // skips of frame 1 saturate.
    foreach (cadence[n]) begin
      if (n % 2 == 0) skip_at[cadence[n]] = (n / 2) % R + 1;
    end
    skip_at[frame1_start+3*P1+7] = R;
    for (int k = 0; k < 4; k++) skip_at[frame1_start+5*P1+2+k] = k % R + 1;
    skip_at[frame1_start+7*P1+11] = 1;
    skip_at[frame1_start+9*P1+4]  = R;
    skip_at[frame1_start+11*P1+8] = R;
    skip_at[frame3_start+3*P3+6]  = R;
    for (int k = 0; k < 3; k++) skip_at[frame3_start+5*P3+10+k] = R;
    skip_at[frame3_start+8*P3+2]   = 1;
    skip_at[frame3_start+10*P3+12] = R;
    skip_at[frame3_start+12*P3+9]  = 1;
    foreach (skip_at[reference]) add_change(K_SKIP_CNT, reference, skip_at[reference]);

    for (t = 0; t < L1; t++) expected_out.push_back(output_cycle(frame1_start, P1, L1, t));
    for (t = 0; t < L3; t++) expected_out.push_back(output_cycle(frame3_start, P3, L3, t));

    // Set up the first set, and the second during frame 1
    must_write(start + 3, ADDR_IRQ_ENABLE, IRQ_BITS);
    must_write(start + 6, ADDR_CFG_W, WS);
    must_write(start + 9, ADDR_CFG_I, 1);
    must_write(start + 12, ADDR_CFG_P, P1);
    must_write(start + 15, ADDR_CFG_L, L1);
    must_write(start + 20, ADDR_COMMAND, 1);

    // A refused J leaves the first set pending, and the shadow J is restored
    must_write(start + 24, ADDR_CFG_J, 32'hFFFF_FFFD);
    must_write(start + 27, ADDR_COMMAND, 1);
    must_write(start + 30, ADDR_CFG_J, 4);

    // A Z off the quarters, a Z below the shifts of the shipped table, and
    // P = 8 at Z = M are refused, each with a read of its code
    must_write(start + 33, ADDR_CFG_Z, M / 4 + 1);
    must_write(start + 35, ADDR_COMMAND, 1);
    place(start + 37, 1'b0, R_STATUS, ADDR_STATUS, '0);
    must_write(start + 39, ADDR_CFG_Z, M / 2);
    must_write(start + 41, ADDR_COMMAND, 1);
    place(start + 43, 1'b0, R_STATUS, ADDR_STATUS, '0);
    must_write(start + 45, ADDR_CFG_Z, M);
    must_write(start + 47, ADDR_CFG_P, 8);
    must_write(start + 49, ADDR_COMMAND, 1);
    place(start + 51, 1'b0, R_STATUS, ADDR_STATUS, '0);
    must_write(start + 53, ADDR_CFG_P, P1);
    must_write(frame1_start + 30, ADDR_CFG_P, P3);
    must_write(frame1_start + 34, ADDR_CFG_L, L3);
    must_write(frame1_start + 38, ADDR_CFG_ES, 1);
    must_write(frame1_start + 46, ADDR_COMMAND, 1);
    must_write(frame3_start - 20, ADDR_CFG_I, 2);
    must_write(frame3_start - 16, ADDR_CFG_ES, 32'hFFFF_FFFE);

    // Writes that land with an event: APPLY with a take, W1C with a setting
    // event, a clear with an increment, and clears one cycle off
    must_write(frame3_start + 1, ADDR_COMMAND, 1);
    must_write(cadence[0] + 1, ADDR_IRQ_STATUS, 32'h1 << IRQ_CADENCE);
    must_write(cadence[1] + 2, ADDR_COUNTERS + 4 * CNT_CADENCE, '0);
    must_write(expected_out[3] + 1, ADDR_COUNTERS + 4 * CNT_POSITIONS, '0);
    must_write(expected_out[4] + 2, ADDR_COUNTERS + 4 * CNT_CORRECTED, '0);
    must_write(expected_out[5], ADDR_COUNTERS + 4 * CNT_CORRECTED, '0);
    must_write(expected_out[7], ADDR_IRQ_STATUS, 32'h1 << IRQ_UNSAT);

    // Every IRQ_STATUS bit cleared ahead of the skips of frame 3, which must
    // set none
    must_write(frame3_start + 2 * P3 + 10, ADDR_IRQ_STATUS, IRQ_BITS);

    // Clears of CNT_SKIP that land with a skip, one cycle before it and one
    // cycle after it
    must_write(frame3_start + 3 * P3 + 6 + 2, ADDR_COUNTERS + 4 * CNT_SKIP, '0);
    must_read(frame3_start + 3 * P3 + 6 + 4, R_COUNTERS + CNT_SKIP);
    must_write(frame3_start + 8 * P3 + 2 + 1, ADDR_COUNTERS + 4 * CNT_SKIP, '1);
    must_read(frame3_start + 8 * P3 + 2 + 3, R_COUNTERS + CNT_SKIP);
    must_write(frame3_start + 12 * P3 + 9 + 3, ADDR_COUNTERS + 4 * CNT_SKIP, '0);
    must_read(frame3_start + 12 * P3 + 9 + 5, R_COUNTERS + CNT_SKIP);

    // The drops are probed in the first half of the passes
    if (pass >= PASSES / 2) begin
      must_write(drop1 + 1, ADDR_IRQ_STATUS, 32'h1 << IRQ_RECON_DROP);
      must_write(drop2 + 2, ADDR_COUNTERS + 4 * CNT_RECON_DROP, '0);
    end
    void'(write_at(frame1_start + 100, ADDR_IRQ_ENABLE, '0));
    void'(write_at(frame1_start + 150, ADDR_IRQ_ENABLE, IRQ_BITS));

    // Probes next to every event, cadence errors alternating between the bit
    // and the counter, and skips last
    foreach (changes[n]) begin
      int kind;
      kind = changes[n].kind;
      if (!(kind inside {K_CAD_IRQ, K_CAD_CNT, K_SKIP_CNT})) begin
        probe(kind, changes[n].land, occurrence[kind]);
        occurrence[kind]++;
      end
    end
    foreach (cadence[n]) begin
      if (n % 2 == 0) begin
        probe(K_CAD_IRQ, cadence[n] + DELAY_LINE_FLAG, n / 2);
      end else begin
        probe(K_CAD_CNT, cadence[n] + DELAY_LINE_COUNT, n / 2);
      end
    end
    foreach (skip_at[reference]) begin
      probe(K_SKIP_CNT, reference + DELAY_LINE_COUNT, occurrence[K_SKIP_CNT]);
      occurrence[K_SKIP_CNT]++;
    end

    // Positions alternate between the bit and the counters
    foreach (expected_out[n]) begin
      if (n % 2 == 0) begin
        probe(K_POS_IRQ, expected_out[n] + DELAY_OUT_FLAG, n / 2);
      end else begin
        probe(K_POS_CNT, expected_out[n] + DELAY_OUT_COUNT, n / 2);
      end
    end

    // Reads of every register fill the rest of the bus
    for (int c = start + 2; c < finish; c++) begin
      if (bus_free(c) && ($urandom_range(0, 3) != 0)) begin
        int reg_index;
        reg_index = $urandom_range(0, REGS - 1);
        place(c, 1'b0, reg_index, address_of(reg_index), '0);
      end
    end
    accesses.sort with (item.access);
  endfunction

  // ---------------------------------------------------------------------------
  // Drive and observe
  // ---------------------------------------------------------------------------
  task automatic run_pass();
    int            next;
    int            beats;
    position_out_t current;

    next  = 0;
    beats = 0;
    while (cycle <= finish) begin
      @(negedge clk);

      // Skips, presented with the cadence errors of the same reference
      skip_now = skip_at.exists(cycle - STATUS_LAG) ? SKIP_W'(skip_at[cycle-STATUS_LAG]) : '0;

      // CNT_SKIP preset before the first access. The counter assertions are
      // off for the clock of the deposit, because the jump is no counter step.
      if ((cycle == start + 1) && (skip_base != '0)) begin
        $assertkill(0, dut.u_regfile.u_events);
        dut.u_regfile.u_events.g_counter[CNT_SKIP].low_q       = skip_base[11:0];
        dut.u_regfile.u_events.g_counter[CNT_SKIP].high_q      = skip_base[31:12];
        dut.u_regfile.u_events.g_counter[CNT_SKIP].high_next_q = skip_base[31:12] + 20'd1;
        dut.u_regfile.u_events.g_counter[CNT_SKIP].carry_q     = 1'b0;
        dut.u_regfile.u_events.g_counter[CNT_SKIP].full_q      = 1'b0;
      end else if (cycle == start + 2) begin
        $asserton(0, dut.u_regfile.u_events);
      end

      // Line
      s_line_tvalid = line_valid.exists(cycle);
      s_line_tdata  = line_valid.exists(cycle) ? line_data[cycle] : '0;
      s_line_tuser  = line_valid.exists(cycle) ? {1'b0, line_sof[cycle]} : '0;
      s_line_tlast  = line_valid.exists(cycle) ? line_last[cycle] : 1'b0;

      // APB
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      if ((next < accesses.size()) && (accesses[next].access - 1 == cycle)) begin
        apb_psel   = 1'b1;
        apb_pwrite = accesses[next].write;
        apb_paddr  = accesses[next].addr;
        apb_pwdata = accesses[next].data;
        apb_pstrb  = 4'hF;
      end else if ((next < accesses.size()) && (accesses[next].access == cycle)) begin
        apb_psel    = 1'b1;
        apb_penable = 1'b1;
      end
      #1;

      if (apb_psel && apb_penable) begin
        check(apb_pslverr === 1'b0, $sformatf("PSLVERR at %h in cycle %0d", apb_paddr, cycle));
        if (accesses[next].write) begin
          change_t change;
          change.land = cycle + DELAY_ACCESS;
          change.kind = (apb_paddr == ADDR_COMMAND) ? K_APPLY : K_WRITE;
          change.a    = apb_paddr;
          change.b    = apb_pwdata;
          change.c    = '0;
          changes.push_back(change);
        end else begin
          reads.push_back('{cycle: cycle, reg_index: accesses[next].reg_index, data: apb_prdata
                          });
        end
        next++;
      end

      irq_seen[cycle] = irq;
      if (dut.dec_status.cadence_err) begin
        cadence_seen[cycle] = 1'b1;
      end

      // Soft output, one record per position
      if (m_soft_tvalid) begin
        if (beats == 0) begin
          current.cycle = cycle;
          current.user  = m_soft_tuser;
          current.tail  = m_soft_tuser[OUT_TAIL];
          foreach (current.post[b]) current.post[b] = POST_MAX;
          beats = current.tail ? TAIL_BEAT : 0;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          current.post[beats*LANES+lane] = $signed(m_soft_tdata[lane*POST_W+:POST_W]);
        end
        beats++;
        if (beats == BEATS) begin
          outputs.push_back(current);
          beats = 0;
        end
      end
    end
    s_line_tvalid = 1'b0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    skip_now      = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Position counts from the output and the line (Codec Specification, 7)
  // ---------------------------------------------------------------------------
  function automatic bit hard_bit(input int frame_first, input int t, input int b);
    return outputs[frame_first+t].post[b] < 0;
  endfunction

  function automatic void position_changes();
    int first [2];
    int length[2];

    first  = '{0, L1};
    length = '{L1, L3};
    check(outputs.size() == L1 + L3, $sformatf(
          "%0d positions emitted, %0d expected", outputs.size(), L1 + L3));
    if (outputs.size() != L1 + L3) begin
      return;
    end

    for (int frame = 0; frame < 2; frame++) begin
      for (int t = 0; t < length[frame]; t++) begin
        int n;
        int corrected;
        int unsat;
        bit flag;
        bit tail;

        n    = first[frame] + t;
        tail = (t >= length[frame] - TAIL_COUNT);
        check(outputs[n].cycle == expected_out[n], $sformatf(
              "position %0d of frame %0d first beat in cycle %0d, expected %0d",
              t,
              frame,
              outputs[n].cycle,
              expected_out[n]
              ));
        check(outputs[n].user[OUT_SOF] == (t == 0), $sformatf("SOF of position %0d", t));

        // Corrected bits, pinned bits excluded
        corrected = 0;
        for (int b = (tail ? M : 0); b < 2 * M; b++) begin
          if ((outputs[n].post[b] < 0) != (committed[frame][t][b] < 0)) begin
            corrected++;
          end
        end

        // Unsatisfied checks of row block t over its present edges
        unsat = 0;
        for (int r = 0; r < M; r++) begin
          bit parity;
          parity = 1'b0;
          for (int j = 0; j < DL; j++) begin
            if (t - j >= 0) begin
              for (int c = 0; c < COLS; c++) begin
                int shift;
                shift = SHIPPED_TABLE[(t-j)%3][j][c];
                parity ^= hard_bit(first[frame], t - j, c * M + (r + shift) % M);
              end
            end
          end
          unsat += parity;
        end
        flag = (unsat != 0);
        check(outputs[n].user[OUT_UNSAT] == flag, $sformatf(
              "UNSAT flag of position %0d of frame %0d, %0d unsatisfied", t, frame, unsat));

        add_change(K_POS_IRQ, outputs[n].cycle, flag);
        add_change(K_POS_CNT, outputs[n].cycle, corrected, unsat, flag);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected registers, replayed from the changes
  // ---------------------------------------------------------------------------
  function automatic word_t merge_field(input word_t data, input int width);
    return data & ((word_t'(1) << width) - 1);
  endfunction

  function automatic void check_pass();
    int    by_land     [int]      [$];
    regs_t held        [int];
    word_t status_code;
    bit    pending;
    bit    idle;
    bit    waiting;
    set_t  shadow;
    set_t  pending_set;
    set_t  active;
    word_t irq_status;
    word_t irq_enable;
    word_t count       [COUNTERS];
    int    read_next;

    position_changes();
    foreach (changes[n]) by_land[changes[n].land].push_back(n);

    status_code = 15;
    pending     = 1'b0;
    idle        = 1'b1;
    waiting     = 1'b0;
    shadow      = '{w: 8, i: 2, p: 16, l: 64, t: 3, j: 4, z: M, es: 0};
    pending_set = shadow;
    active      = shadow;
    irq_status  = '0;
    irq_enable  = '0;
    foreach (count[k]) count[k] = '0;
    count[CNT_SKIP] = skip_base;

    // Every cadence error reaches the register file STATUS_LAG cycles after
    // its reference, the cycle in which the skips of that reference are
    // forced
    foreach (cadence[n]) begin
      check(cadence_seen.exists(cadence[n] + STATUS_LAG), $sformatf(
            "cadence error of cycle %0d not presented in cycle %0d",
            cadence[n],
            cadence[n] + STATUS_LAG
            ));
    end
    foreach (cadence_seen[c]) begin
      int found[$];
      found = cadence.find_first_index with (item + STATUS_LAG == c);
      check(found.size() != 0, $sformatf("cadence error presented in cycle %0d, not expected", c));
    end

    for (int c = start; c <= finish + 4; c++) begin
      regs_t now;

      // Changes that land in cycle c, in the order of their kinds
      if (by_land.exists(c)) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          for (int q = 0; q < by_land[c].size(); q++) begin
            change_t change;
            change = changes[by_land[c][q]];
            if (change.kind != kind) continue;
            case (kind)
              K_WRITE: begin
                case (addr_t'(change.a))
                  ADDR_IRQ_STATUS: irq_status &= ~change.b;
                  ADDR_IRQ_ENABLE: irq_enable = change.b & IRQ_BITS;
                  ADDR_CFG_W:      shadow.w = merge_field(change.b, W_W);
                  ADDR_CFG_I:      shadow.i = merge_field(change.b, I_W);
                  ADDR_CFG_P:      shadow.p = merge_field(change.b, P_W);
                  ADDR_CFG_L:      shadow.l = merge_field(change.b, L_W);
                  ADDR_CFG_T:      shadow.t = merge_field(change.b, T_W);
                  ADDR_CFG_J:      shadow.j = merge_field(change.b, J_W);
                  ADDR_CFG_Z:      shadow.z = merge_field(change.b, Z_W);
                  ADDR_CFG_ES:     shadow.es = merge_field(change.b, 1);
                  default: begin
                    for (int k = 0; k < COUNTERS; k++) begin
                      if (addr_t'(change.a) == ADDR_COUNTERS + addr_t'(4 * k)) count[k] = '0;
                    end
                  end
                endcase
              end
              K_TAKE: begin
                check(pending, $sformatf("scenario takes no pending set in cycle %0d", c));
                pending = 1'b0;
                active = pending_set;
                irq_status[IRQ_DEC_TAKE] = 1'b1;
              end
              K_APPLY: begin
                status_code = apply_code(shadow);
                codes_seen[status_code] = 1'b1;
                if (status_code == 0) begin
                  pending     = 1'b1;
                  pending_set = shadow;
                end else begin
                  irq_status[IRQ_REFUSED] = 1'b1;
                end
              end
              K_IDLE: begin
                idle    = 1'b1;
                waiting = 1'b0;
              end
              K_ACCEPT:   idle = 1'b0;
              K_CAD_IRQ:  irq_status[IRQ_CADENCE] = 1'b1;
              K_CAD_CNT:  count[CNT_CADENCE]++;
              K_DROP_IRQ: begin
                irq_status[IRQ_RECON_DROP] = 1'b1;
                if (change.a[0]) waiting = 1'b1;
              end
              K_DROP_CNT: count[CNT_RECON_DROP]++;
              K_SKIP_CNT: begin
                logic [32:0] sum;
                sum = {1'b0, count[CNT_SKIP]} + 33'(change.a);
                count[CNT_SKIP] = sum[32] ? '1 : sum[31:0];
              end
              K_POS_IRQ:  if (change.a[0]) irq_status[IRQ_UNSAT] = 1'b1;
              K_POS_CNT: begin
                count[CNT_POSITIONS]++;
                count[CNT_CORRECTED] += change.a;
                count[CNT_UNSAT] += change.b;
                count[CNT_UNSAT_POS] += change.c;
              end
              default:    ;
            endcase
          end
        end
      end

      now[R_STATUS]       = status_code | 32'hF0 | (word_t'(pending) << ST_PENDING) |
                            (word_t'(idle) << ST_IDLE) | (word_t'(waiting) << ST_WAIT);
      now[R_IRQ_STATUS] = irq_status;
      now[R_IRQ_ENABLE] = irq_enable;
      now[R_DEC_ACTIVE]   = word_t'(active.w[3:0]) | (word_t'(active.i) << 4) |
                            (word_t'(active.t) << 8) | (word_t'(active.w[4]) << 11) |
                            (word_t'(active.j) << 12) | (word_t'(active.es) << ACTIVE_ES) |
                            (word_t'(active.p) << 16);
      now[R_DEC_ACTIVE_L] = word_t'(active.l) | (word_t'(active.z) << 16);
      now[R_CFG_W] = word_t'(shadow.w);
      now[R_CFG_I] = word_t'(shadow.i);
      now[R_CFG_P] = word_t'(shadow.p);
      now[R_CFG_L] = word_t'(shadow.l);
      now[R_CFG_T] = word_t'(shadow.t);
      now[R_CFG_J] = word_t'(shadow.j);
      now[R_CFG_Z] = word_t'(shadow.z);
      now[R_CFG_ES] = word_t'(shadow.es);
      for (int k = 0; k < COUNTERS; k++) now[R_COUNTERS+k] = count[k];
      held[c] = now;

      if (irq_seen.exists(c)) begin
        check(irq_seen[c] === ((irq_status & irq_enable) != '0), $sformatf(
              "irq %b in cycle %0d, IRQ_STATUS %h, IRQ_ENABLE %h",
              irq_seen[c],
              c,
              irq_status,
              irq_enable
              ));
      end
    end

    // Every read against the register as held in its cycle
    foreach (reads[n]) begin
      read_t read;
      read = reads[n];
      if ((read.reg_index == R_COUNTERS + CNT_SKIP) && (read.data === '1)) begin
        skip_full_read = 1'b1;
      end
      check(read.data === held[read.cycle][read.reg_index], $sformatf(
            "read of %h in cycle %0d returned %h, expected %h",
            address_of(
                read.reg_index
            ),
            read.cycle,
            read.data,
            held[read.cycle][read.reg_index]
            ));

      // A read that sees a change land in its own cycle, or misses one that
      // lands in the next
      foreach (changes[q]) begin
        word_t mask;
        mask = affected(changes[q].kind, read.reg_index);
        if (mask == '0) continue;
        if ((changes[q].land == read.cycle) &&
            (((held[read.cycle-1][read.reg_index] ^ held[read.cycle][read.reg_index]) & mask) != '0)) begin
          hit_at[changes[q].kind][read.reg_index] = 1'b1;
        end
        if ((changes[q].land == read.cycle + 1) &&
            (((held[read.cycle][read.reg_index] ^ held[read.cycle+1][read.reg_index]) & mask) != '0)) begin
          hit_before[changes[q].kind][read.reg_index] = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    passed        = 0;
    failed        = 0;
    rst_n         = 1'b0;
    s_line_tvalid = 1'b0;
    s_line_tdata  = '0;
    s_line_tuser  = '0;
    s_line_tlast  = 1'b0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    apb_pwrite    = 1'b0;
    apb_paddr     = '0;
    apb_pwdata    = '0;
    apb_pstrb     = '0;
    apb_pprot     = '0;
    skip_now      = '0;
    foreach (codes_seen[k]) codes_seen[k] = 1'b0;
    skip_full_read = 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      for (int r = 0; r < REGS; r++) begin
        hit_at[k][r]     = 1'b0;
        hit_before[k][r] = 1'b0;
      end
    end

    for (pass = 0; pass < PASSES; pass++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      start = cycle;
      build_pass();
      run_pass();
      check_pass();
    end

    // Every event kind was read in the cycle before it lands and in the
    // cycle it lands, on every register it changes
    for (int kind = K_TAKE; kind < KINDS; kind++) begin
      for (int r = 0; r < REGS; r++) begin
        if ((kind == K_APPLY) || (affected(kind, r) == '0)) continue;
        check(hit_before[kind][r] && hit_at[kind][r], $sformatf(
              "event kind %0d on %h not probed on both sides of its cycle (%b%b)",
              kind,
              address_of(
                  r
              ),
              hit_before[kind][r],
              hit_at[kind][r]
              ));
      end
    end

    check(skip_full_read, "no read of CNT_SKIP found it saturated");

    // The scenario reaches the accepted set and the refusals it aims at
    foreach (codes_seen[k]) begin
      if (k inside {0, 8, 9, 10, 11}) begin
        check(codes_seen[k], $sformatf("no APPLY gave code %0d", k));
      end
    end

    $display("dmg_events_tb M=%0d: %0d passed, %0d failed", M, passed, failed);
    $finish;
  end

endmodule
