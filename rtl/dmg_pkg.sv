// =============================================================================
// dmg_pkg.sv : parameters, configuration and unit interface types
// =============================================================================

`ifndef DMG_M
`define DMG_M 256
`endif

`ifndef DMG_R
`define DMG_R 2
`endif

package dmg_pkg;

  // ---------------------------------------------------------------------------
  // Design-time parameters
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned M           = `DMG_M;         // circulant size
  localparam int unsigned R           = `DMG_R;         // row processors, 1 or 2
  localparam int unsigned SHIFT_W     = $clog2(M);
  localparam int unsigned LANES       = M / 8;          // LLRs per line beat
  localparam int unsigned BEATS       = 16;             // line, soft and coded beats per position at Z = M
  localparam int unsigned TAIL_BEAT   = 8;              // first beat of a tail position at Z = M
  localparam int unsigned HD_BEATS    = 4;              // hard-decision and information beats at Z = M
  localparam int unsigned PARITY_BEATS = BEATS / 2;     // parity beats of a position at Z = M
  localparam int unsigned PHASES      = 4;              // puncturing masks, one for each t mod 4
  localparam int unsigned QUARTERS    = 4;              // Z is a whole number of quarters of M
  localparam int unsigned QUARTER     = M / QUARTERS;   // lanes per quarter
  localparam int unsigned HD_W        = M / 4;          // bits per hard-decision beat
  localparam int unsigned COLS        = 2;              // information and parity column
  localparam int unsigned DL          = 4;              // positions per row block
  localparam int unsigned EDGES       = DL * COLS;      // check degree
  localparam int unsigned EDGE_W      = $clog2(EDGES);
  localparam int unsigned GROUPS      = 4;              // bank groups, bank mod 4
  localparam int unsigned W_MIN       = 4;
  localparam int unsigned W_MAX       = 8 * R;
  localparam int unsigned NB          = W_MAX + 4;      // position banks
  localparam int unsigned GROUP_BANKS = NB / GROUPS;    // banks per group
  localparam int unsigned BANK_W      = $clog2(NB);
  localparam int unsigned GSEL_W      = $clog2(GROUP_BANKS);
  localparam int unsigned ENTRY_W     = $clog2(W_MAX);  // message entries
  localparam int unsigned I_MAX       = 8;
  localparam int unsigned T_MAX       = 4;
  localparam int unsigned PHASE_W     = $clog2(T_MAX);
  localparam int unsigned P_MIN       = 8;
  localparam int unsigned P_MAX       = 255;
  localparam int unsigned L_MIN       = 16;
  localparam int unsigned L_MAX       = 512;
  localparam int unsigned J_MIN       = 3;              // (3,6) protograph
  localparam int unsigned J_MAX       = DL;             // (4,8) protograph
  localparam int unsigned CONTEXTS    = R + 1;          // decoder frame contexts
  localparam int unsigned CTX_W       = $clog2(CONTEXTS);

  // Slot timing, in slot cycles of the line port
  localparam int unsigned D           = 5;              // read to visible write-back
  localparam int unsigned ISSUE_A     = 2;              // pass 0, index 0
  localparam int unsigned COMMIT_C    = 2;              // commit at cycle C - 1 of the next slot
  localparam int unsigned CAPTURE_X   = 4;              // exit capture of the target
  localparam int unsigned ES_F        = 6;              // issue of a visit to its flags known

  // Number formats
  localparam int unsigned LLR_W       = 6;
  localparam int unsigned POST_W      = 8;
  localparam int unsigned MAG_W       = 5;
  localparam int unsigned MSG_W       = MAG_W + 1;
  localparam int unsigned DELTA_W     = 7;
  localparam int unsigned Q_W         = 9;
  localparam int          LLR_MAX     = 31;
  localparam int          POST_MAX    = 127;
  localparam int          MAG_MAX     = 31;
  localparam int unsigned BETA        = 1;              // min-sum offset

  // Field widths
  localparam int unsigned W_W         = 5;              // W up to 16 in every build
  localparam int unsigned I_W         = 4;
  localparam int unsigned P_W         = 8;
  localparam int unsigned L_W         = 10;
  localparam int unsigned T_W         = 3;
  localparam int unsigned J_W         = 3;
  localparam int unsigned Z_W         = SHIFT_W + 1;    // Z up to M
  localparam int unsigned QUARTER_W   = $clog2(QUARTERS);
  localparam int unsigned POS_W       = L_W;
  localparam int unsigned CYCLE_W     = P_W;
  localparam int unsigned COUNT_W     = 32;
  localparam int unsigned CORR_W      = $clog2(COLS * M + 1);
  localparam int unsigned SENT_W      = $clog2(PARITY_BEATS + 1);
  localparam int unsigned PBEAT_W     = $clog2(PARITY_BEATS);
  localparam int unsigned UNSAT_W     = $clog2(M + 1);

  // Stream widths
  localparam int unsigned LINE_W      = LANES * LLR_W;
  localparam int unsigned SOFT_W      = LANES * POST_W;
  localparam int unsigned CODED_W     = LANES;
  localparam int unsigned INFO_W      = HD_W;
  localparam int unsigned LINE_USER_W = 2;              // start of frame, new set
  localparam int unsigned OUT_USER_W  = 4;              // start of frame, tail, unsatisfied, cadence

  // Line and coded TUSER bits
  localparam int unsigned USER_SOF    = 0;
  localparam int unsigned USER_NEWSET = 1;

  // Decoder output TUSER bits
  localparam int unsigned OUT_SOF     = 0;
  localparam int unsigned OUT_TAIL    = 1;
  localparam int unsigned OUT_UNSAT   = 2;
  localparam int unsigned OUT_CADENCE = 3;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef logic [SHIFT_W-1:0] shift_t;

  // Frame context index, 0 to CONTEXTS - 1, used in turn
  typedef logic [CTX_W-1:0] ctx_id_t;

  // Amounts of a QSN rotation of M lanes, as dmg_qsn_shifter makes them, for
  // users that register them ahead of the shift networks
  typedef struct packed {
    shift_t         up;
    shift_t         down;
    logic [Z_W-1:0] split;
  } qsn_amount_t;

  // Last quarter of M in use, Z / (M/4) - 1, so lanes 0 to Z - 1 are quarters
  // 0 to this value and a position takes 4 (quarter + 1) line beats
  typedef logic [QUARTER_W-1:0] quarter_t;

  // table[e][j][c]: phase e, row-block offset j, column c
  typedef shift_t [T_MAX-1:0][DL-1:0][COLS-1:0] table_t;

  // Puncturing mask of one phase, bit n set when parity beat n is not sent.
  // Bits at and above 2Q are ignored.
  typedef logic [PARITY_BEATS-1:0] punct_t;
  typedef punct_t [PHASES-1:0] punct_set_t;

  typedef struct packed {
    punct_set_t     pm;      // masks PM[t mod 4]
    logic           es;      // early stopping
    table_t         shifts;
    logic [Z_W-1:0] z;
    logic [J_W-1:0] j;
    logic [T_W-1:0] t;
    logic [L_W-1:0] l;
    logic [P_W-1:0] p;
    logic [I_W-1:0] i;
    logic [W_W-1:0] w;
  } cfg_t;

  // Frame context: what may differ between two frames in flight
  typedef struct packed {
    logic           es;
    table_t         shifts;
    logic [Z_W-1:0] z;
    logic [J_W-1:0] j;
    logic [T_W-1:0] t;
    logic [L_W-1:0] l;
    logic [I_W-1:0] i;
  } ctx_t;

  // Shipped table and reset set
  `include "dmg_shipped_table.svh"

  localparam cfg_t CFG_RESET = '{
      pm    : '0,
      es    : 1'b0,
      shifts: SHIPPED_TABLE,
      z     : Z_W'(M),
      j     : J_W'(J_MAX),
      t     : T_W'(SHIPPED_T),
      l     : L_W'(64),
      p     : P_W'(16),
      i     : I_W'(2),
      w     : W_W'(8)
  };

  // APPLY status codes, first failed rule
  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_W_RANGE     = 4'd1,
    ST_I_RANGE     = 4'd2,
    ST_P_RANGE     = 4'd3,
    ST_L_RANGE     = 4'd4,
    ST_T_RANGE     = 4'd5,
    ST_FIT_SLOT    = 4'd6,
    ST_FIT_WB      = 4'd7,
    ST_J_RANGE     = 4'd8,
    ST_Z_RANGE     = 4'd9,
    ST_SHIFT_RANGE = 4'd10,
    ST_FIT_BEATS   = 4'd11,
    ST_PUNCT_ALL   = 4'd12,
    ST_NONE        = 4'd15
  } apply_status_e;

  // ---------------------------------------------------------------------------
  // Slot grid and position tags
  // ---------------------------------------------------------------------------
  // cycle is the slot cycle of the line beat held in the slotter input
  // register, so every unit schedules in line-port slot cycles one clock late.
  typedef struct packed {
    logic               first;  // cycle == 0
    logic               last;   // cycle == P - 1
    logic [CYCLE_W-1:0] cycle;
  } grid_t;

  // One tag per slot, presented for one clock at cycle 0 of the next slot
  typedef struct packed {
    logic               strobe;
    logic               valid;    // slot held a position of a frame
    ctx_id_t            ctx;
    logic [POS_W-1:0]   pos;      // frame-relative index
    logic [PHASE_W-1:0] phase;    // pos mod T
    logic               first;    // pos == 0
    logic               last;     // pos == L - 1
    logic               tail;     // pos >= L - J + 1
    quarter_t           quarter;  // Z of the frame
    punct_t             sent;     // parity beats sent, below 2Q
    logic               cadence;  // cadence error in the slot
    logic [BANK_W-1:0]  bank;     // slot index mod NB
  } slot_tag_t;

  // Frame start, presented for one clock when a start of frame is accepted
  typedef struct packed {
    logic    strobe;
    ctx_id_t ctx;
    logic    take;    // the pending set becomes the applied set
  } frame_start_t;

  // ---------------------------------------------------------------------------
  // Window LLR store
  // ---------------------------------------------------------------------------
  // verilog_format: off
  typedef logic signed [LLR_W-1:0]  llr_t;
  typedef logic signed [POST_W-1:0] post_t;
  typedef post_t [COLS-1:0][M-1:0]  position_t;
  // verilog_format: on

  // Selects and steering fields that reach every lane are registered once
  // for each run of COPY_LANES lanes, to keep their buffer trees short.
  // verilog_format: off
  localparam int unsigned COPY_LANES = (M < 16) ? M : 16;
  localparam int unsigned COPIES     = M / COPY_LANES;
  // verilog_format: on

  // Lanes at and above Z are masked a quarter at a time, so a mask run is no
  // longer than a quarter or a copy run.
  // verilog_format: off
  localparam int unsigned MASK_LANES = (QUARTER < COPY_LANES) ? QUARTER : COPY_LANES;
  localparam int unsigned MASK_RUNS  = M / MASK_LANES;
  // verilog_format: on

  // Issue and write-back select one bank of each group
  typedef logic [GROUPS-1:0][GSEL_W-1:0] group_sel_t;

  // Store selects, one-hot, for each column and lane run
  // verilog_format: off
  typedef logic [GROUPS-1:0][COLS-1:0][COPIES-1:0][GROUP_BANKS-1:0] group_hot_t;
  typedef logic [COLS-1:0][COPIES-1:0][NB-1:0]                      bank_hot_t;
  // verilog_format: on

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    bank_hot_t         hot;    // bank, one-hot, all zero without valid
    position_t         post;
  } commit_t;


  // ---------------------------------------------------------------------------
  // Sequencer to code table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                      valid;       // not a bubble
    logic                      first;       // first visit, zero message state
    ctx_id_t                   ctx;
    logic [POS_W-1:0]          pos;         // frame-relative index of the row block
    logic [PHASE_W-1:0]        phase;       // pos mod T
    logic [BANK_W-1:0]         bank;        // bank of the newest position
    logic [ENTRY_W-1:0]        entry;       // message entry
    logic [GROUPS-1:0][DL-1:0] offset_hot;  // row-block offset of each bank group, one-hot
  } issue_req_t;

  // ---------------------------------------------------------------------------
  // Sequencer to settle unit
  // ---------------------------------------------------------------------------
  // Step formed in this clock, two clocks ahead of its issue. The index is
  // that of the window of this clock, whatever slot the issue falls in.
  typedef struct packed {
    logic           valid;  // window index below W
    logic           first;  // pass 0 at the newest index
    logic [W_W-1:0] index;
  } settle_req_t;

  // ---------------------------------------------------------------------------
  // Code table to datapath
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   present;
    logic   pinned;
    shift_t shift;
  } edge_t;

  // Edges of an issue are ordered by bank group, edge index = 2 * group + column
  typedef edge_t [GROUPS-1:0][COLS-1:0] issue_edges_t;

  // Forward QSN amounts of every edge, worked out from its shift and Z
  typedef qsn_amount_t [GROUPS-1:0][COLS-1:0] issue_amounts_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic [ENTRY_W-1:0] entry;
    quarter_t           quarter;  // Z of the row block's frame
    group_sel_t         sel;
    issue_edges_t       edges;
    issue_amounts_t     forward;
  } issue_t;

  // Syndrome query, edges ordered by row-block offset j
  typedef edge_t [DL-1:0][COLS-1:0] query_edges_t;

  // ---------------------------------------------------------------------------
  // Check messages
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [EDGES-1:0]  sign;
    logic [EDGE_W-1:0] idx;
    logic [MAG_W-1:0]  min2;
    logic [MAG_W-1:0]  min1;
  } msg_state_t;

  typedef msg_state_t [M-1:0] msg_row_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    msg_row_t           state;
  } msg_write_t;

  // ---------------------------------------------------------------------------
  // Row processor to write-back
  // ---------------------------------------------------------------------------
  // verilog_format: off
  typedef logic signed [DELTA_W-1:0]        delta_t;
  typedef delta_t [M-1:0]                   delta_col_t;
  typedef delta_col_t [GROUPS-1:0][COLS-1:0] delta_row_t;
  // verilog_format: on

  typedef struct packed {
    logic         valid;
    quarter_t     quarter;     // Z of the row block's frame
    logic         read_unsat;  // read signs leave a check unsatisfied or read a posterior of 0
    group_sel_t   sel;
    group_hot_t   hot;         // sel, one-hot
    issue_edges_t edges;       // present and pinned decide the writes
    delta_row_t   delta;       // in bit order, after the inverse shift
  } wb_req_t;

  // Early-stopping flags of the visit on one processor, D clocks after its
  // issue. Both row blocks of a pair see a change of a shared posterior.
  typedef struct packed {
    logic valid;    // the write-back of a visit lands in this clock
    logic disturb;  // read unsatisfied, a hard decision changed or a zero written
  } visit_flags_t;

  // ---------------------------------------------------------------------------
  // Exit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    ctx_id_t            ctx;
    logic [POS_W-1:0]   pos;
    logic [PHASE_W-1:0] phase;
    logic               first;
    logic               last;
    logic               tail;
    quarter_t           quarter;
    punct_t             sent;
    logic               cadence;
    logic [BANK_W-1:0]  bank;
  } exit_req_t;

  // Per exiting position, one clock at its first output beat
  typedef struct packed {
    logic               valid;
    logic               unsat_flag;
    logic [UNSAT_W-1:0] unsat;
    logic [CORR_W-1:0]  corrected;
  } exit_stats_t;

  // ---------------------------------------------------------------------------
  // Register file and decoder control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic pending_valid;
    cfg_t pending;
    logic enable;
    logic enable_next;    // DEC_EN as the next clock sees it
    logic sync_set;       // take a set only at a marked start of frame or a claim
  } dec_ctrl_t;

  // Row blocks skipped in one issue step, 0 to R
  localparam int unsigned SKIP_W = $clog2(R + 1);

  typedef struct packed {
    logic              take;         // pending set taken this clock
    logic              frame_start;
    logic              cadence_err;
    logic              recon_drop;
    logic              idle;
    logic              wait_idle;    // a W or P change waits for idle
    logic [SKIP_W-1:0] skipped;      // row blocks skipped by early stopping
    cfg_t              applied;
  } dec_status_t;

  // APB4 slave
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef struct packed {
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [APB_ADDR_W-1:0]   paddr;
    logic [APB_DATA_W-1:0]   pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic                  pready;
    logic                  pslverr;
  } apb_rsp_t;

  // Encoder control, used with the codec top
  typedef struct packed {
    logic pending_valid;
    cfg_t pending;
    logic enable;
  } enc_ctrl_t;

  localparam int unsigned LATE_W = $clog2(HD_BEATS + 1);

  // Encoder empty-slot rules, in encoder slots
  // verilog_format: off
  localparam int unsigned L_RESET     = 64;         // L of the reset set
  localparam int unsigned ENC_GAP     = 2 * 8 + 3;  // W_MAX + 3 of a two-processor decoder
  localparam int unsigned RESET_GAP   = L_RESET + ENC_GAP;
  localparam int unsigned CHANGE_GAP  = ENC_GAP + 1;
  localparam int unsigned INFO_BUFFER = 8;          // information beats held
  // verilog_format: on

  // Shifts of the row blocks that one position joins, S[phase][j][c]
  typedef shift_t [DL-1:0][COLS-1:0] enc_row_t;

  // Encoder to code table
  typedef struct packed {
    logic               take;     // a frame took the pending set
    logic               start;    // a frame starts at this cutoff
    logic [PHASE_W-1:0] phase;    // phase of the position being coded
    cfg_t               pending;
  } enc_table_req_t;

  typedef struct packed {
    cfg_t           newest;  // set of the newest frame
    logic [T_W-1:0] send_t;  // T of the frame being sent
    enc_row_t       row;     // shifts at the requested phase, one clock later
  } enc_table_rsp_t;

  // Grid to information input. The late beats of a position are counted in
  // its cutoff cycle, and its stored beats are taken one clock later, from
  // the state that the cutoff cycle left.
  typedef struct packed {
    logic             valid;  // a started frame's position p <= L - J
    logic [POS_W-1:0] pos;
  } enc_check_t;

  // info and pos belong to the position that continues the frame being
  // sent, and a start takes position 0 of the waiting frame instead.
  typedef struct packed {
    logic             valid;  // the next slot holds a position
    logic             start;
    logic             info;   // p <= L - J
    logic [POS_W-1:0] pos;
  } enc_cut_t;

  typedef struct packed {
    logic [M-1:0]      info;  // missing beats enter as zero
    logic [LATE_W-1:0] late;  // beats missing at the cutoff
  } enc_take_t;

  // Information input state, from flops except the beat of this clock
  typedef struct packed {
    logic first;     // first beat of a frame accepted
    logic take;      // ... with a set pending
    logic last_err;
    logic waiting;   // a frame waits for its start
    logic ready;     // its position 0 is present
    logic took;      // it took a pending set
  } enc_input_t;

  typedef struct packed {
    logic              take;         // a frame took the pending set
    logic              frame_start;
    logic [LATE_W-1:0] late_beats;   // beats encoded as zero at a cutoff
    logic              last_err;
    cfg_t              applied;      // set of the newest frame
  } enc_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Issue steps of a pass, ceil(W / R), and the pass spacing S = max(steps, D)
  function automatic logic [W_W-1:0] steps(input logic [W_W-1:0] w);
    return (w + W_W'(R - 1)) >> $clog2(R);
  endfunction

  function automatic logic [W_W-1:0] spacing(input logic [W_W-1:0] w);
    return (steps(w) > W_W'(D)) ? steps(w) : W_W'(D);
  endfunction

  // Tail positions of a frame, J - 1, whose information column is zero
  function automatic logic [J_W-1:0] tails(input logic [J_W-1:0] j);
    return j - J_W'(1);
  endfunction

  // Circulant size Z = (quarter + 1) M/4 of a set, and its checks
  function automatic quarter_t last_quarter(input logic [Z_W-1:0] z);
    return quarter_t'((z - Z_W'(1)) >> (SHIFT_W - QUARTER_W));
  endfunction

  function automatic logic [Z_W-1:0] size_of(input quarter_t quarter);
    return Z_W'({quarter, {(SHIFT_W - QUARTER_W) {1'b0}}}) + Z_W'(QUARTER);
  endfunction

  function automatic logic z_valid(input logic [Z_W-1:0] z);
    return (z != '0) && (z <= Z_W'(M)) && (z[SHIFT_W-QUARTER_W-1:0] == '0);
  endfunction

  // Every shift in use (e < T, j < J) is below Z. The compares run side by
  // side, and an entry out of use is masked whatever it holds.
  function automatic logic shifts_below(input table_t shifts, input logic [T_W-1:0] t,
                                        input logic [J_W-1:0] j_used, input logic [Z_W-1:0] z);
    logic over;
    over = 1'b0;
    for (int e = 0; e < T_MAX; e++) begin
      for (int j = 0; j < DL; j++) begin
        for (int c = 0; c < COLS; c++) begin
          over = over | ((T_W'(e) < t) && (J_W'(j) < j_used) && (Z_W'(shifts[e][j][c]) >= z));
        end
      end
    end
    return !over;
  endfunction

  // Quarters of the lanes in use, bit n for lanes n M/4 to (n + 1) M/4 - 1
  function automatic logic [QUARTERS-1:0] quarter_mask(input quarter_t quarter);
    logic [QUARTERS-1:0] mask;
    for (int n = 0; n < QUARTERS; n++) begin
      mask[n] = (QUARTER_W'(n) <= quarter);
    end
    return mask;
  endfunction

  // Line, soft and coded beats of a position, 4 (quarter + 1), and the first
  // beat of its parity column, which is also the first beat of a tail position
  function automatic logic [CYCLE_W-1:0] line_beats(input quarter_t quarter);
    return CYCLE_W'({quarter, 2'b00}) + CYCLE_W'(4);
  endfunction

  function automatic logic [CYCLE_W-1:0] parity_beat(input quarter_t quarter);
    return CYCLE_W'({quarter, 1'b0}) + CYCLE_W'(2);
  endfunction

  // Parity beats of a position that are sent under its phase's mask
  function automatic punct_t sent_parity(input punct_t mask, input quarter_t quarter);
    punct_t sent;
    for (int n = 0; n < PARITY_BEATS; n++) begin
      sent[n] = !mask[n] && (PBEAT_W'(n) <= PBEAT_W'({quarter, 1'b1}));
    end
    return sent;
  endfunction

  function automatic logic [SENT_W-1:0] sent_count(input punct_t sent);
    logic [SENT_W-1:0] count;
    count = '0;
    for (int n = 0; n < PARITY_BEATS; n++) begin
      count = count + SENT_W'(sent[n]);
    end
    return count;
  endfunction

  // Cycles of a slot that carry beats, 2Q information cycles and then the
  // sent parity beats, which is also the first cycle after the last beat
  function automatic logic [CYCLE_W-1:0] slot_beats(input punct_t sent, input quarter_t quarter);
    return parity_beat(quarter) + CYCLE_W'(sent_count(sent));
  endfunction

  // Parity beat carried at parity cycle n of a slot, the n-th sent beat
  function automatic logic [PBEAT_W-1:0] nth_sent(input punct_t sent, input logic [PBEAT_W-1:0] n);
    logic [PBEAT_W-1:0] beat;
    logic [ SENT_W-1:0] seen;
    beat = '0;
    seen = '0;
    for (int b = 0; b < PARITY_BEATS; b++) begin
      if (sent[b]) begin
        if (seen == SENT_W'(n)) begin
          beat = PBEAT_W'(b);
        end
        seen = seen + SENT_W'(1);
      end
    end
    return beat;
  endfunction

  function automatic qsn_amount_t qsn_amount(input shift_t shift, input quarter_t quarter,
                                             input logic inverse);
    qsn_amount_t    amount;
    logic [Z_W-1:0] rest;
    rest = size_of(quarter) - Z_W'(shift);
    if (inverse) begin
      amount.up    = rest[SHIFT_W-1:0];
      amount.down  = shift;
      amount.split = Z_W'(shift);
    end else begin
      amount.up    = shift;
      amount.down  = rest[SHIFT_W-1:0];
      amount.split = rest;
    end
    return amount;
  endfunction

  function automatic group_hot_t group_hot(input group_sel_t sel);
    group_hot_t hot;
    for (int k = 0; k < GROUPS; k++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int r = 0; r < COPIES; r++) begin
          for (int s = 0; s < GROUP_BANKS; s++) begin
            hot[k][c][r][s] = (sel[k] == GSEL_W'(s));
          end
        end
      end
    end
    return hot;
  endfunction

  function automatic bank_hot_t bank_hot(input logic [BANK_W-1:0] bank);
    bank_hot_t hot;
    for (int c = 0; c < COLS; c++) begin
      for (int r = 0; r < COPIES; r++) begin
        for (int b = 0; b < NB; b++) begin
          hot[c][r][b] = (bank == BANK_W'(b));
        end
      end
    end
    return hot;
  endfunction

endpackage
