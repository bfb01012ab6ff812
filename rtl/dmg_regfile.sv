// =============================================================================
// dmg_regfile.sv : APB4 access, shadow set, APPLY and read data
// =============================================================================

module dmg_regfile
  import dmg_pkg::*;
  import dmg_reg_pkg::*;
#(
    parameter type apb_req_t    = dmg_pkg::apb_req_t,
    parameter type apb_rsp_t    = dmg_pkg::apb_rsp_t,
    parameter type cfg_t        = dmg_pkg::cfg_t,
    parameter type dec_ctrl_t   = dmg_pkg::dec_ctrl_t,
    parameter type dec_status_t = dmg_pkg::dec_status_t,
    parameter type enc_ctrl_t   = dmg_pkg::enc_ctrl_t,
    parameter type enc_status_t = dmg_pkg::enc_status_t,
    parameter type exit_stats_t = dmg_pkg::exit_stats_t,
    parameter type event_req_t  = dmg_reg_pkg::event_req_t,
    parameter type event_rsp_t  = dmg_reg_pkg::event_rsp_t,
    parameter bit  VARIANT_A    = 1'b1
) (
    input logic clk,
    // The assertions sample rst_n through disable iff, which lint takes for a
    // synchronous use of the asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave, PPROT and PADDR[1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp,

    // Decoder control, frame_start is only checked by the assertions
    output dec_ctrl_t   dec_ctrl,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_status_t dec_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Encoder control, tied off in variant B
    output enc_ctrl_t   enc_ctrl,
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_status_t enc_status,
    /* verilator lint_on UNUSEDSIGNAL */

    // Exit counts
    input exit_stats_t exit_stats,

    // Interrupt
    output logic irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // verilog_format: off
  localparam addr_t ADDR_ID            = 12'h000;
  localparam addr_t ADDR_PARAM         = 12'h004;
  localparam addr_t ADDR_CTRL          = 12'h008;
  localparam addr_t ADDR_COMMAND       = 12'h00C;
  localparam addr_t ADDR_STATUS        = 12'h010;
  localparam addr_t ADDR_IRQ_STATUS    = 12'h014;
  localparam addr_t ADDR_IRQ_ENABLE    = 12'h018;
  localparam addr_t ADDR_VERSION       = 12'h01C;
  localparam addr_t ADDR_CFG_W         = 12'h020;
  localparam addr_t ADDR_CFG_I         = 12'h024;
  localparam addr_t ADDR_CFG_P         = 12'h028;
  localparam addr_t ADDR_CFG_L         = 12'h02C;
  localparam addr_t ADDR_CFG_T         = 12'h030;
  localparam addr_t ADDR_CFG_J         = 12'h034;
  localparam addr_t ADDR_CFG_Z         = 12'h038;
  localparam addr_t ADDR_CFG_ES        = 12'h03C;
  localparam addr_t ADDR_DEC_ACTIVE    = 12'h040;
  localparam addr_t ADDR_DEC_ACTIVE_L  = 12'h044;
  localparam addr_t ADDR_ENC_ACTIVE    = 12'h048;
  localparam addr_t ADDR_ENC_ACTIVE_L  = 12'h04C;
  localparam addr_t ADDR_CAPABILITY    = 12'h050;
  localparam addr_t ADDR_CFG_PM        = 12'h054;
  localparam addr_t ADDR_DEC_ACTIVE_PM = 12'h058;
  localparam addr_t ADDR_ENC_ACTIVE_PM = 12'h05C;
  localparam addr_t ADDR_COUNTERS      = 12'h080;
  localparam addr_t ADDR_TABLE         = 12'h100;

  localparam word_t      ID_VALUE      = 32'h444D_4701;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd7;

  // Listed registers, one select bit each, counters last
  localparam int unsigned SEL_ID            = 0;
  localparam int unsigned SEL_PARAM         = 1;
  localparam int unsigned SEL_CTRL          = 2;
  localparam int unsigned SEL_COMMAND       = 3;
  localparam int unsigned SEL_STATUS        = 4;
  localparam int unsigned SEL_IRQ_STATUS    = 5;
  localparam int unsigned SEL_IRQ_ENABLE    = 6;
  localparam int unsigned SEL_CFG_W         = 7;
  localparam int unsigned SEL_CFG_I         = 8;
  localparam int unsigned SEL_CFG_P         = 9;
  localparam int unsigned SEL_CFG_L         = 10;
  localparam int unsigned SEL_CFG_T         = 11;
  localparam int unsigned SEL_DEC_ACTIVE    = 12;
  localparam int unsigned SEL_DEC_ACTIVE_L  = 13;
  localparam int unsigned SEL_ENC_ACTIVE    = 14;
  localparam int unsigned SEL_ENC_ACTIVE_L  = 15;
  localparam int unsigned SEL_TABLE         = 16;
  localparam int unsigned SEL_VERSION       = 17;
  localparam int unsigned SEL_CFG_J         = 18;
  localparam int unsigned SEL_CFG_Z         = 19;
  localparam int unsigned SEL_CAPABILITY    = 20;
  localparam int unsigned SEL_CFG_ES        = 21;
  localparam int unsigned SEL_CFG_PM        = 22;
  localparam int unsigned SEL_DEC_ACTIVE_PM = 23;
  localparam int unsigned SEL_ENC_ACTIVE_PM = 24;
  localparam int unsigned SEL_COUNTERS      = 25;
  localparam int unsigned SELECTS           = SEL_COUNTERS + COUNTERS;

  // CTRL bits
  localparam int unsigned CTRL_DEC_EN   = 0;
  localparam int unsigned CTRL_ENC_EN   = 1;
  localparam int unsigned CTRL_SYNC_SET = 2;
  localparam int unsigned CTRL_W        = 3;

  // COMMAND bits
  localparam int unsigned CMD_APPLY_DEC = 0;
  localparam int unsigned CMD_APPLY_ENC = 1;

  localparam int unsigned ENTRIES   = T_MAX * DL * COLS;
  localparam int unsigned ENTRY_AW  = $clog2(ENTRIES);
  localparam int unsigned SPAN_W    = 2 * W_W + 2;
  localparam int unsigned BYTES     = APB_DATA_W / 8;
  localparam int unsigned ACTIVE_Z  = 16;          // Z in DEC_ACTIVE_L and ENC_ACTIVE_L
  localparam int unsigned ACTIVE_W4 = 11;          // W[4] in DEC_ACTIVE and ENC_ACTIVE
  localparam int unsigned ACTIVE_ES = 15;          // ES in DEC_ACTIVE and ENC_ACTIVE

  localparam logic [CTRL_W-1:0] CTRL_RESET    = {1'b0, VARIANT_A, 1'b1};
  localparam logic [CTRL_W-1:0] CTRL_WRITABLE = {1'b1, VARIANT_A, 1'b1};
  // verilog_format: on

  typedef shift_t [ENTRIES-1:0] entries_t;
  typedef logic [SELECTS-1:0] select_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic word_t byte_mask(input logic [BYTES-1:0] strobe);
    word_t mask;
    for (int n = 0; n < BYTES; n++) begin
      mask[n*8+:8] = {8{strobe[n]}};
    end
    return mask;
  endfunction

  function automatic word_t merge(input word_t current, input word_t data, input word_t mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // Terms of the fit rules that depend on W or I alone
  typedef struct packed {
    logic [W_W-1:0] steps;    // N = ceil(W / R)
    logic [W_W-1:0] spacing;  // S = max(N, D)
    logic [I_W-1:0] passes;   // I - 1
  } fit_terms_t;

  function automatic fit_terms_t fit_terms(input logic [W_W-1:0] w, input logic [I_W-1:0] i);
    fit_terms_t terms;
    terms.steps   = steps(w);
    terms.spacing = spacing(w);
    terms.passes  = i - I_W'(1);
    return terms;
  endfunction

  // Sent parity beats of each phase and Q, which the beat rules compare
  // with P
  typedef struct packed {
    logic [PHASES-1:0][SENT_W-1:0] sent;
    quarter_t                      quarter;
  } beat_counts_t;

  function automatic beat_counts_t beat_counts(input logic [Z_W-1:0] z, input punct_set_t pm);
    beat_counts_t counts;
    counts.quarter = last_quarter(z);
    for (int phase = 0; phase < PHASES; phase++) begin
      counts.sent[phase] = sent_count(sent_parity(pm[phase], counts.quarter));
    end
    return counts;
  endfunction

  // Rules of the refused-set table up to SHIFT_RANGE, first failure wins. ES
  // has no rule, because both of its values are in range.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic apply_status_e check_main(input cfg_t set, input fit_terms_t terms);
    /* verilator lint_on UNUSEDSIGNAL */
    logic          [SPAN_W-1:0] span;
    logic          [SPAN_W-1:0] period;
    apply_status_e              status;

    span   = SPAN_W'(terms.passes) * SPAN_W'(terms.spacing);
    period = SPAN_W'(set.p);

    // First failed rule
    if ((set.w < W_W'(W_MIN)) || (set.w > W_W'(W_MAX))) begin
      status = ST_W_RANGE;
    end else if ((set.i < I_W'(1)) || (set.i > I_W'(I_MAX))) begin
      status = ST_I_RANGE;
    end else if (set.p < P_W'(P_MIN)) begin
      status = ST_P_RANGE;
    end else if ((set.l < L_W'(L_MIN)) || (set.l > L_W'(L_MAX))) begin
      status = ST_L_RANGE;
    end else if ((set.t < T_W'(1)) || (set.t > T_W'(T_MAX))) begin
      status = ST_T_RANGE;
    end else if (span + SPAN_W'(terms.steps) > period) begin
      status = ST_FIT_SLOT;
    end else if (span + SPAN_W'(D) + SPAN_W'(1) > period) begin
      status = ST_FIT_WB;
    end else if ((set.j < J_W'(J_MIN)) || (set.j > J_W'(J_MAX))) begin
      status = ST_J_RANGE;
    end else if (!z_valid(set.z)) begin
      status = ST_Z_RANGE;
    end else if (!shifts_below(set.shifts, set.t, set.j, set.z)) begin
      status = ST_SHIFT_RANGE;
    end else begin
      status = ST_OK;
    end
    return status;
  endfunction

  // The beat rules, which follow SHIFT_RANGE. P ≥ 2Q + n_s is checked for
  // every phase against P − 2Q, which needs no largest count.
  function automatic apply_status_e check_beats(input logic [P_W-1:0] p,
                                                input beat_counts_t counts);
    logic          [P_W+1:0] q;
    logic          [P_W+1:0] room;
    logic                    fits;
    logic                    none_sent;
    apply_status_e           status;

    q         = (P_W + 2)'(counts.quarter) + (P_W + 2)'(1);
    room      = (P_W + 2)'(p) - (q << 1);
    fits      = (3 * q <= (P_W + 2)'(p));
    none_sent = 1'b0;
    for (int phase = 0; phase < PHASES; phase++) begin
      fits      = fits && ((P_W + 2)'(counts.sent[phase]) <= room);
      none_sent = none_sent || (counts.sent[phase] == '0);
    end

    if (!fits) begin
      status = ST_FIT_BEATS;
    end else if (none_sent) begin
      status = ST_PUNCT_ALL;
    end else begin
      status = ST_OK;
    end
    return status;
  endfunction

  function automatic apply_status_e merge_codes(input apply_status_e main,
                                                input apply_status_e beat);
    return (main != ST_OK) ? main : beat;
  endfunction

  function automatic apply_status_e check_set(input cfg_t set, input fit_terms_t terms,
                                              input beat_counts_t counts);
    return merge_codes(check_main(set, terms), check_beats(set.p, counts));
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  addr_t                          addr;
  logic                           setup;
  logic                           hit_table;
  logic          [  ENTRY_AW-1:0] table_index;
  select_t                        select;
  logic                           read_only;

  select_t                        write_select_q;
  select_t                        read_select_q;
  logic                           error_q;
  logic          [     BYTES-1:0] strobe_q;
  logic          [  ENTRY_AW-1:0] table_index_q;
  word_t                          write_mask;
  logic          [   PHASE_W-1:0] table_phase;
  logic          [$clog2(DL)-1:0] table_offset;
  logic                           table_column;

  logic          [    CTRL_W-1:0] ctrl_q;
  logic          [    CTRL_W-1:0] ctrl_d;

  cfg_t                           shadow_q;
  fit_terms_t                     shadow_terms_q;
  beat_counts_t                   setup_z_counts_q;
  beat_counts_t                   setup_pm_counts_q;
  beat_counts_t                   shadow_counts_q;
  logic          [       W_W-1:0] shadow_w_next;
  logic          [       I_W-1:0] shadow_i_next;
  logic          [       Z_W-1:0] shadow_z_next;
  punct_set_t                     shadow_pm_next;
  entries_t                       shadow_entries;
  apply_status_e                  shadow_main_q;
  apply_status_e                  shadow_beat_code_q;
  apply_status_e                  shadow_code;
  logic                           apply_dec;
  logic                           apply_enc;
  logic                           accepted;

  cfg_t                           dec_pending_q;
  logic                           dec_pending_valid_q;
  apply_status_e                  dec_code_q;
  cfg_t                           enc_pending_q;
  logic                           enc_pending_valid_q;
  apply_status_e                  enc_code_q;
  logic                           enc_take;

  event_req_t                     event_req;
  event_rsp_t                     event_rsp;

  word_t         [   SELECTS-1:0] read_value;
  word_t                          read_data;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign addr = {apb_req.paddr[APB_ADDR_W-1:2], 2'b00};
  assign setup = apb_req.psel && !apb_req.penable;

  assign hit_table = (addr >= ADDR_TABLE) && (addr < ADDR_TABLE + addr_t'(4 * ENTRIES));
  assign table_index = addr[ENTRY_AW+1:2];

  always_comb begin
    select    = '0;
    read_only = 1'b0;

    case (addr)
      ADDR_ID: begin
        select[SEL_ID] = 1'b1;
        read_only      = 1'b1;
      end
      ADDR_PARAM: begin
        select[SEL_PARAM] = 1'b1;
        read_only         = 1'b1;
      end
      ADDR_CTRL:       select[SEL_CTRL] = 1'b1;
      ADDR_COMMAND:    select[SEL_COMMAND] = 1'b1;
      ADDR_STATUS: begin
        select[SEL_STATUS] = 1'b1;
        read_only          = 1'b1;
      end
      ADDR_IRQ_STATUS: select[SEL_IRQ_STATUS] = 1'b1;
      ADDR_IRQ_ENABLE: select[SEL_IRQ_ENABLE] = 1'b1;
      ADDR_VERSION: begin
        select[SEL_VERSION] = 1'b1;
        read_only           = 1'b1;
      end
      ADDR_CFG_W:      select[SEL_CFG_W] = 1'b1;
      ADDR_CFG_I:      select[SEL_CFG_I] = 1'b1;
      ADDR_CFG_P:      select[SEL_CFG_P] = 1'b1;
      ADDR_CFG_L:      select[SEL_CFG_L] = 1'b1;
      ADDR_CFG_T:      select[SEL_CFG_T] = 1'b1;
      ADDR_CFG_J:      select[SEL_CFG_J] = 1'b1;
      ADDR_CFG_Z:      select[SEL_CFG_Z] = 1'b1;
      ADDR_CFG_ES:     select[SEL_CFG_ES] = 1'b1;
      ADDR_DEC_ACTIVE: begin
        select[SEL_DEC_ACTIVE] = 1'b1;
        read_only              = 1'b1;
      end
      ADDR_DEC_ACTIVE_L: begin
        select[SEL_DEC_ACTIVE_L] = 1'b1;
        read_only                = 1'b1;
      end
      ADDR_ENC_ACTIVE: begin
        select[SEL_ENC_ACTIVE] = 1'b1;
        read_only              = 1'b1;
      end
      ADDR_ENC_ACTIVE_L: begin
        select[SEL_ENC_ACTIVE_L] = 1'b1;
        read_only                = 1'b1;
      end
      ADDR_CAPABILITY: begin
        select[SEL_CAPABILITY] = 1'b1;
        read_only              = 1'b1;
      end
      ADDR_CFG_PM:     select[SEL_CFG_PM] = 1'b1;
      ADDR_DEC_ACTIVE_PM: begin
        select[SEL_DEC_ACTIVE_PM] = 1'b1;
        read_only                 = 1'b1;
      end
      ADDR_ENC_ACTIVE_PM: begin
        select[SEL_ENC_ACTIVE_PM] = 1'b1;
        read_only                 = 1'b1;
      end
      default: begin
        select[SEL_TABLE] = hit_table;
        for (int k = 0; k < COUNTERS; k++) begin
          select[SEL_COUNTERS+k] = (addr == ADDR_COUNTERS + addr_t'(4 * k));
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Setup phase registers
  // ---------------------------------------------------------------------------
  // The access phase acts on the decode registered here, so that no APB input
  // reaches the counters or the read data. PREADY is always high, so the
  // access is the cycle after the setup, and a setup phase in reset is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select_q <= '0;
      read_select_q  <= '0;
      error_q        <= 1'b0;
      strobe_q       <= '0;
      table_index_q  <= '0;
    end else begin
      write_select_q <= (setup && apb_req.pwrite) ? select : '0;
      read_select_q  <= (setup && !apb_req.pwrite) ? select : '0;
      error_q        <= setup && ((select == '0) || (apb_req.pwrite && read_only));
      strobe_q       <= apb_req.pstrb;
      table_index_q  <= table_index;
    end
  end

  assign write_mask = byte_mask(strobe_q);

  // Entry n = 8e + 2j + c
  assign {table_phase, table_offset, table_column} = table_index_q;

  // ---------------------------------------------------------------------------
  // Control and shadow set
  // ---------------------------------------------------------------------------
  assign ctrl_d = write_select_q[SEL_CTRL] ? CTRL_W'(merge(
      word_t'(ctrl_q), apb_req.pwdata, write_mask
  )) & CTRL_WRITABLE : ctrl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  assign shadow_entries = entries_t'(shadow_q.shifts);
  assign shadow_w_next  = W_W'(merge(word_t'(shadow_q.w), apb_req.pwdata, write_mask));
  assign shadow_i_next  = I_W'(merge(word_t'(shadow_q.i), apb_req.pwdata, write_mask));
  assign shadow_z_next  = Z_W'(merge(word_t'(shadow_q.z), apb_req.pwdata, write_mask));
  assign shadow_pm_next = punct_set_t'(merge(word_t'(shadow_q.pm), apb_req.pwdata, write_mask));

  // The fit terms of W and I are worked out as the fields are written, which
  // keeps their adds and compares off the registered check of the set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_terms_q <= fit_terms(CFG_RESET.w, CFG_RESET.i);
    end else if (write_select_q[SEL_CFG_W]) begin
      shadow_terms_q <= fit_terms(shadow_w_next, shadow_q.i);
    end else if (write_select_q[SEL_CFG_I]) begin
      shadow_terms_q <= fit_terms(shadow_q.w, shadow_i_next);
    end
  end

  // The counts of sent beats are worked out in the setup phase of every
  // access, for a write of Z and for a write of the masks, because PWDATA
  // and PSTRB hold from the setup phase on. In the access phase they would
  // follow the input delay of the port and miss the clock. The access phase
  // of a CFG_Z or CFG_PM write loads its counts beside the shadow field.
  word_t setup_mask;

  assign setup_mask = byte_mask(apb_req.pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_z_counts_q  <= beat_counts(CFG_RESET.z, CFG_RESET.pm);
      setup_pm_counts_q <= beat_counts(CFG_RESET.z, CFG_RESET.pm);
    end else if (setup) begin
      setup_z_counts_q <= beat_counts(
          Z_W'(merge(word_t'(shadow_q.z), apb_req.pwdata, setup_mask)), shadow_q.pm
      );
      setup_pm_counts_q <= beat_counts(
          shadow_q.z, punct_set_t'(merge(word_t'(shadow_q.pm), apb_req.pwdata, setup_mask))
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_counts_q <= beat_counts(CFG_RESET.z, CFG_RESET.pm);
    end else if (write_select_q[SEL_CFG_Z]) begin
      shadow_counts_q <= setup_z_counts_q;
    end else if (write_select_q[SEL_CFG_PM]) begin
      shadow_counts_q <= setup_pm_counts_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CFG_RESET;
    end else begin
      if (write_select_q[SEL_CFG_W]) begin
        shadow_q.w <= shadow_w_next;
      end
      if (write_select_q[SEL_CFG_I]) begin
        shadow_q.i <= shadow_i_next;
      end
      if (write_select_q[SEL_CFG_P]) begin
        shadow_q.p <= P_W'(merge(word_t'(shadow_q.p), apb_req.pwdata, write_mask));
      end
      if (write_select_q[SEL_CFG_L]) begin
        shadow_q.l <= L_W'(merge(word_t'(shadow_q.l), apb_req.pwdata, write_mask));
      end
      if (write_select_q[SEL_CFG_T]) begin
        shadow_q.t <= T_W'(merge(word_t'(shadow_q.t), apb_req.pwdata, write_mask));
      end
      if (write_select_q[SEL_CFG_J]) begin
        shadow_q.j <= J_W'(merge(word_t'(shadow_q.j), apb_req.pwdata, write_mask));
      end
      if (write_select_q[SEL_CFG_Z]) begin
        shadow_q.z <= shadow_z_next;
      end
      if (write_select_q[SEL_CFG_ES]) begin
        shadow_q.es <= 1'(merge(word_t'(shadow_q.es), apb_req.pwdata, write_mask));
      end
      if (write_select_q[SEL_CFG_PM]) begin
        shadow_q.pm <= shadow_pm_next;
      end
      if (write_select_q[SEL_TABLE]) begin
        shadow_q.shifts[table_phase][table_offset][table_column] <=
            SHIFT_W'(merge(word_t'(shadow_entries[table_index_q]), apb_req.pwdata, write_mask));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APPLY
  // ---------------------------------------------------------------------------
  // The check of the shadow set is registered in two parts, the rules up to
  // SHIFT_RANGE with their multiply and shift compares, and the beat rules
  // with their counts of sent beats, and the first failure is picked in the
  // clock of the APPLY. A shadow write completes at least two clocks before
  // the next access phase, so both parts are current in the clock of every
  // APPLY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_main_q      <= ST_OK;
      shadow_beat_code_q <= ST_OK;
    end else begin
      shadow_main_q      <= check_main(shadow_q, shadow_terms_q);
      shadow_beat_code_q <= check_beats(shadow_q.p, shadow_counts_q);
    end
  end

  assign shadow_code = merge_codes(shadow_main_q, shadow_beat_code_q);

  assign accepted = (shadow_code == ST_OK);
  assign enc_take = VARIANT_A && enc_status.take;

  assign apply_dec = write_select_q[SEL_COMMAND] && strobe_q[0] && apb_req.pwdata[CMD_APPLY_DEC];
  assign apply_enc = VARIANT_A && write_select_q[SEL_COMMAND] && strobe_q[0] &&
                     apb_req.pwdata[CMD_APPLY_ENC];

  // An APPLY in the clock of a take wins, and its set stays pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pending_q       <= CFG_RESET;
      dec_pending_valid_q <= 1'b0;
      dec_code_q          <= ST_NONE;
    end else begin
      if (apply_dec) begin
        dec_code_q <= shadow_code;
      end
      if (apply_dec && accepted) begin
        dec_pending_q       <= shadow_q;
        dec_pending_valid_q <= 1'b1;
      end else if (dec_status.take) begin
        dec_pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_pending_q       <= CFG_RESET;
      enc_pending_valid_q <= 1'b0;
      enc_code_q          <= ST_NONE;
    end else begin
      if (apply_enc) begin
        enc_code_q <= shadow_code;
      end
      if (apply_enc && accepted) begin
        enc_pending_q       <= shadow_q;
        enc_pending_valid_q <= 1'b1;
      end else if (enc_take) begin
        enc_pending_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    dec_ctrl               = '0;
    dec_ctrl.pending_valid = dec_pending_valid_q;
    dec_ctrl.pending       = dec_pending_q;
    dec_ctrl.enable        = ctrl_q[CTRL_DEC_EN];
    dec_ctrl.enable_next   = ctrl_d[CTRL_DEC_EN];
    dec_ctrl.sync_set      = ctrl_q[CTRL_SYNC_SET];

    enc_ctrl               = '0;
    enc_ctrl.pending_valid = enc_pending_valid_q;
    enc_ctrl.pending       = enc_pending_q;
    enc_ctrl.enable        = ctrl_q[CTRL_ENC_EN];
  end

  // ---------------------------------------------------------------------------
  // Counters and interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    event_req                  = '0;
    event_req.irq_status_write = write_select_q[SEL_IRQ_STATUS];
    event_req.irq_enable_write = write_select_q[SEL_IRQ_ENABLE];
    event_req.clear            = write_select_q[SEL_COUNTERS+:COUNTERS];
    event_req.data             = apb_req.pwdata;
    event_req.mask             = write_mask;
    event_req.refused          = (apply_dec || apply_enc) && !accepted;
  end

  dmg_reg_events #(
      .event_req_t (event_req_t),
      .event_rsp_t (event_rsp_t),
      .dec_status_t(dec_status_t),
      .enc_status_t(enc_status_t),
      .exit_stats_t(exit_stats_t),
      .VARIANT_A   (VARIANT_A)
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .event_req (event_req),
      .event_rsp (event_rsp),
      .dec_status(dec_status),
      .enc_status(enc_status),
      .exit_stats(exit_stats),
      .irq       (irq)
  );

  // ---------------------------------------------------------------------------
  // Read and response
  // ---------------------------------------------------------------------------
  always_comb begin
    read_value                                  = '0;
    read_value[SEL_ID]                          = ID_VALUE;
    read_value[SEL_PARAM][15:0]                 = 16'(M);
    read_value[SEL_PARAM][19:16]                = 4'(D);
    read_value[SEL_PARAM][23:20]                = 4'(W_MAX % 16);
    read_value[SEL_PARAM][24]                   = VARIANT_A;
    read_value[SEL_CTRL][CTRL_W-1:0]            = ctrl_q;
    read_value[SEL_STATUS][3:0]                 = dec_code_q;
    read_value[SEL_STATUS][7:4]                 = enc_code_q;
    read_value[SEL_STATUS][8]                   = dec_pending_valid_q;
    read_value[SEL_STATUS][9]                   = enc_pending_valid_q;
    read_value[SEL_STATUS][10]                  = dec_status.idle;
    read_value[SEL_STATUS][11]                  = dec_status.wait_idle;
    read_value[SEL_IRQ_STATUS][IRQ_W-1:0]       = event_rsp.irq_status;
    read_value[SEL_IRQ_ENABLE][IRQ_W-1:0]       = event_rsp.irq_enable;
    read_value[SEL_VERSION][15:8]               = VERSION_MAJOR;
    read_value[SEL_VERSION][7:0]                = VERSION_MINOR;
    read_value[SEL_CFG_W][W_W-1:0]              = shadow_q.w;
    read_value[SEL_CFG_I][I_W-1:0]              = shadow_q.i;
    read_value[SEL_CFG_P][P_W-1:0]              = shadow_q.p;
    read_value[SEL_CFG_L][L_W-1:0]              = shadow_q.l;
    read_value[SEL_CFG_T][T_W-1:0]              = shadow_q.t;
    read_value[SEL_CFG_J][J_W-1:0]              = shadow_q.j;
    read_value[SEL_CFG_Z][Z_W-1:0]              = shadow_q.z;
    read_value[SEL_CFG_ES][0]                   = shadow_q.es;
    read_value[SEL_CFG_PM]                      = word_t'(shadow_q.pm);
    read_value[SEL_DEC_ACTIVE][3:0]             = dec_status.applied.w[3:0];
    read_value[SEL_DEC_ACTIVE][ACTIVE_W4]       = dec_status.applied.w[4];
    read_value[SEL_DEC_ACTIVE][7:4]             = dec_status.applied.i;
    read_value[SEL_DEC_ACTIVE][10:8]            = dec_status.applied.t;
    read_value[SEL_DEC_ACTIVE][14:12]           = dec_status.applied.j;
    read_value[SEL_DEC_ACTIVE][ACTIVE_ES]       = dec_status.applied.es;
    read_value[SEL_DEC_ACTIVE][23:16]           = dec_status.applied.p;
    read_value[SEL_DEC_ACTIVE_L][L_W-1:0]       = dec_status.applied.l;
    read_value[SEL_DEC_ACTIVE_L][ACTIVE_Z+:Z_W] = dec_status.applied.z;
    read_value[SEL_DEC_ACTIVE_PM]               = word_t'(dec_status.applied.pm);
    read_value[SEL_CAPABILITY][3:0]             = 4'(R);
    read_value[SEL_CAPABILITY][12:8]            = 5'(W_MAX);
    read_value[SEL_CAPABILITY][31:16]           = 16'(M);
    if (VARIANT_A) begin
      read_value[SEL_ENC_ACTIVE][3:0]             = enc_status.applied.w[3:0];
      read_value[SEL_ENC_ACTIVE][ACTIVE_W4]       = enc_status.applied.w[4];
      read_value[SEL_ENC_ACTIVE][7:4]             = enc_status.applied.i;
      read_value[SEL_ENC_ACTIVE][10:8]            = enc_status.applied.t;
      read_value[SEL_ENC_ACTIVE][14:12]           = enc_status.applied.j;
      read_value[SEL_ENC_ACTIVE][ACTIVE_ES]       = enc_status.applied.es;
      read_value[SEL_ENC_ACTIVE][23:16]           = enc_status.applied.p;
      read_value[SEL_ENC_ACTIVE_L][L_W-1:0]       = enc_status.applied.l;
      read_value[SEL_ENC_ACTIVE_L][ACTIVE_Z+:Z_W] = enc_status.applied.z;
      read_value[SEL_ENC_ACTIVE_PM]               = word_t'(enc_status.applied.pm);
    end

    read_value[SEL_TABLE][SHIFT_W-1:0] = shadow_entries[table_index_q];
    for (int k = 0; k < COUNTERS; k++) begin
      read_value[SEL_COUNTERS+k] = event_rsp.count[k];
    end
  end

  // The select is one-hot or zero, so the read is an AND-OR of the registers
  always_comb begin
    read_data = '0;
    for (int s = 0; s < SELECTS; s++) begin
      read_data = read_data | (read_select_q[s] ? read_value[s] : '0);
    end
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = 1'b1;
    apb_rsp.prdata  = read_data;
    apb_rsp.pslverr = error_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_apb_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.penable |-> apb_req.psel && $past(
      apb_req.psel && !apb_req.penable
  ))
  else $error("PENABLE without a setup cycle");

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_req.psel && !apb_req.penable |=> apb_req.psel && apb_req.penable)
  else $error("setup cycle not followed by an access cycle");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel && !apb_req.penable |=> $stable(
      apb_req.paddr
  ) && $stable(
      apb_req.pwrite
  ) && $stable(
      apb_req.pwdata
  ) && $stable(
      apb_req.pstrb
  ))
  else $error("APB request changed between setup and access");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req.psel |-> !$isunknown(
      {apb_req.penable, apb_req.pwrite, apb_req.paddr, apb_req.pstrb}
  ))
  else $error("unknown APB control while selected");

  a_select_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_select_q != '0) || (read_select_q != '0) || error_q |->
      apb_req.psel && apb_req.penable)
  else $error("registered APB select outside an access cycle");

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_select_q | read_select_q))
  else $error("APB select not one-hot");

  a_apb_response :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready && !$isunknown(
      apb_rsp.pslverr
  ))
  else $error("PREADY low or PSLVERR unknown");

  fit_terms_t    dec_pending_terms;
  beat_counts_t  dec_pending_beat;
  apply_status_e dec_pending_code;
  fit_terms_t    enc_pending_terms;
  beat_counts_t  enc_pending_beat;
  apply_status_e enc_pending_code;

  always_comb begin
    dec_pending_terms = fit_terms(dec_ctrl.pending.w, dec_ctrl.pending.i);
    dec_pending_beat  = beat_counts(dec_ctrl.pending.z, dec_ctrl.pending.pm);
    dec_pending_code  = check_set(dec_ctrl.pending, dec_pending_terms, dec_pending_beat);
    enc_pending_terms = fit_terms(enc_ctrl.pending.w, enc_ctrl.pending.i);
    enc_pending_beat  = beat_counts(enc_ctrl.pending.z, enc_ctrl.pending.pm);
    enc_pending_code  = check_set(enc_ctrl.pending, enc_pending_terms, enc_pending_beat);
  end

  a_dec_pending_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_ctrl.pending_valid |-> (dec_pending_code == ST_OK))
  else $error("pending decoder set does not fit, code %0d", dec_pending_code);

  a_enc_pending_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_ctrl.pending_valid |-> (enc_pending_code == ST_OK))
  else $error("pending encoder set does not fit, code %0d", enc_pending_code);

  a_dec_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_status.take |-> dec_pending_valid_q && dec_status.frame_start)
  else $error("decoder take without a pending set or a frame start");

  a_enc_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_take |-> enc_pending_valid_q && enc_status.frame_start)
  else $error("encoder take without a pending set or a frame start");

  if (!VARIANT_A) begin : g_check_variant_b
    a_enc_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !enc_ctrl.pending_valid && !enc_ctrl.enable)
    else $error("encoder control active in variant B");
  end

  // A pending set only ever holds an accepted J, even after its take
  a_pending_j_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dec_pending_q.j inside {J_W'(J_MIN), J_W'(J_MAX)}) &&
      (enc_pending_q.j inside {J_W'(J_MIN), J_W'(J_MAX)}))
  else $error("pending set holds J %0d and %0d", dec_pending_q.j, enc_pending_q.j);

  a_pending_z_range :
  assert property (@(posedge clk) disable iff (!rst_n) z_valid(
      dec_pending_q.z
  ) && z_valid(
      enc_pending_q.z
  ))
  else $error("pending set holds Z %0d and %0d", dec_pending_q.z, enc_pending_q.z);

  // An accepted APPLY captures the whole shadow set, ES and table included
  a_dec_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_dec && accepted |=> dec_pending_q == $past(
      shadow_q
  ))
  else $error("decoder pending set differs from the shadow set it captured");

  a_enc_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_enc && accepted |=> enc_pending_q == $past(
      shadow_q
  ))
  else $error("encoder pending set differs from the shadow set it captured");

  a_shadow_es_held :
  assert property (@(posedge clk) disable iff (!rst_n) !write_select_q[SEL_CFG_ES] |=> $stable(
      shadow_q.es
  ))
  else $error("shadow ES changed without a CFG_ES write");

  a_shadow_pm_held :
  assert property (@(posedge clk) disable iff (!rst_n) !write_select_q[SEL_CFG_PM] |=> $stable(
      shadow_q.pm
  ))
  else $error("shadow masks changed without a CFG_PM write");

  fit_terms_t    shadow_terms_want;
  apply_status_e shadow_code_want;

  always_comb begin
    shadow_terms_want = fit_terms(shadow_q.w, shadow_q.i);
    shadow_code_want = check_set(shadow_q, shadow_terms_want, beat_counts(shadow_q.z, shadow_q.pm));
  end

  a_shadow_terms :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_terms_q == shadow_terms_want)
  else $error("fit terms of the shadow set unlike W %0d and I %0d", shadow_q.w, shadow_q.i);

  a_shadow_counts :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_counts_q == beat_counts(
      shadow_q.z, shadow_q.pm
  ))
  else
    $error("sent-beat counts of the shadow set unlike Z %0d and masks %h", shadow_q.z, shadow_q.pm);

  a_shadow_code_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apply_dec || apply_enc) |-> (shadow_code == shadow_code_want))
  else $error("APPLY met a shadow check that is one write behind");

`endif

endmodule
