// =============================================================================
// dmg_tb_tests_counters.svh : counter and status reads during traffic
// =============================================================================

// -----------------------------------------------------------------------------
// t_counters: reads back to back through every decoder event
// -----------------------------------------------------------------------------
// Every cycle below is planned from the event cycles of the Deming-LDPC
// Interface, section 4.6. A counter lands 3 cycles after a line event and 2
// after an output event, an IRQ_STATUS bit 2 and 1 cycles after them, and a
// write 1 cycle after its access.
class dmg_t_counters extends dmg_tb_extra_test;
  localparam int P_SLOT   = 25;
  localparam int L_FRAME  = 24;

  bit [31:0] last_read[bit [11:0]];
  int        unsat_seen;

  function new(dmg_tb_env env);
    super.new("t_counters", env);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected values
  // ---------------------------------------------------------------------------
  // The model's record of the position whose first beat left in a cycle
  function dmg_position_record emitted(longint cycle);
    dmg_model model = env.scoreboard.model;
    for (int k = model.num_records() - 1; k >= 0; k--)
      if (model.get_record(k).output_cycle == cycle) return model.get_record(k);
    dmg_tb_log::fail($sformatf("no position left at cycle %0d", cycle));
    return null;
  endfunction

  static function longint line_event(dmg_tb_frame frame, int position, int beat);
    return frame.sof_cycle + longint'(position) * frame.P() + beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------
  // Counters, STATUS and IRQ_STATUS read back to back, one idle cycle after
  // every fourth read so both parities meet the events. No counter may fall
  // within a run, because nothing clears it.
  task read_run(longint last_cycle);
    bit [11:0] regs[] = '{REG_STATUS, REG_CNT_POSITIONS, REG_IRQ_STATUS, REG_CNT_CADENCE,
                          REG_CNT_UNSAT_POS, REG_STATUS, REG_CNT_UNSAT, REG_CNT_CORRECTED,
                          REG_CNT_RECON_DROP, REG_IRQ_STATUS};
    int        count = 0;
    last_read.delete();
    env.apb.max_idle = 0;
    while (now() + 3 < last_cycle) begin
      bit [11:0] addr = regs[count % regs.size()];
      bit [31:0] data;
      env.read(addr, data);
      if (addr >= REG_CNT_POSITIONS && last_read.exists(addr))
        dmg_tb_log::check(data >= last_read[addr],
                          $sformatf("counter 0x%03h fell from %0d to %0d without a clear", addr,
                                    last_read[addr], data));
      last_read[addr] = data;
      count++;
      if (count % 4 == 0) env.cycles(1);
    end
    env.apb.max_idle = 2;
  endtask

  // A clearing write whose clear lands offset cycles after an increment
  // lands, between two reads; returns the second read
  task clear_at(bit [11:0] addr, longint lands, int offset, output bit [31:0] data);
    bit [31:0] earlier;
    env.read(addr, earlier, 0, lands + offset - 3);
    env.write(addr, $urandom(), 4'hF, lands + offset - 1);
    env.read(addr, data, 0, lands + (offset > 0 ? offset : 0) + 1);
  endtask

  // A W1C write of IRQ_STATUS landing offset cycles after a setting event,
  // between two reads; returns the second read
  task w1c_at(bit [31:0] bits, longint lands, int offset, output bit [31:0] data);
    bit [31:0] earlier;
    env.read(REG_IRQ_STATUS, earlier, 0, lands + offset - 3);
    env.write(REG_IRQ_STATUS, bits, 4'hF, lands + offset - 1);
    env.read(REG_IRQ_STATUS, data, 0, lands + (offset > 0 ? offset : 0) + 1);
  endtask

  task check_bit(bit [31:0] data, int index, bit expected, string what);
    dmg_tb_log::check(data[index] == expected,
                      $sformatf("%s: IRQ_STATUS 0x%08h, bit %0d expected %0b", what, data, index, expected));
  endtask

  task check_count(bit [31:0] data, longint expected, string what);
    dmg_tb_log::check(data == 32'(expected), $sformatf("%s: %0d, expected %0d", what, data, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // First frame: line events, then the first output positions
  task first_frame(dmg_tb_frame one);
    longint    start = one.sof_cycle;
    longint    out;
    bit [31:0] data;
    dmg_position_record record;

    // Take, DEC_IDLE and the first cadence error under back-to-back reads
    read_run(start + 80);

    // Cadence errors against clearing and W1C writes
    clear_at(REG_CNT_CADENCE, line_event(one, 3, 18) + 3, 0, data);
    check_count(data, 1, "CNT_CADENCE cleared as an error landed");
    w1c_at(32'(1) << EVENT_CADENCE, line_event(one, 5, 18) + 2, 0, data);
    check_bit(data, EVENT_CADENCE, 1, "CADENCE cleared as an error landed");

    // Output positions, with one more cadence error between them
    out = one.records[0].due();
    dmg_tb_log::check(out == start + longint'(one.set.W + 2) * P_SLOT,
                      $sformatf("position 0 due at %0d", out));
    clear_at(REG_CNT_POSITIONS, out + 2, 0, data);
    check_count(data, 1, "CNT_POSITIONS cleared as a position landed");
    w1c_at(32'(1) << EVENT_CADENCE, line_event(one, 7, 16) + 2, 1, data);
    check_bit(data, EVENT_CADENCE, 0, "CADENCE cleared one cycle after an error landed");

    out = one.records[1].due();
    w1c_at('1, out + 1, 0, data);
    record = emitted(out);
    check_bit(data, EVENT_UNSAT, record.unsatisfied != 0, "UNSAT cleared as a position landed");
    unsat_seen += record.unsatisfied != 0;

    out = one.records[2].due();
    clear_at(REG_CNT_UNSAT_POS, out + 2, 0, data);
    record = emitted(out);
    check_count(data, record.unsatisfied != 0, "CNT_UNSAT_POS cleared as a position landed");

    out = one.records[3].due();
    clear_at(REG_CNT_UNSAT, out + 2, 0, data);
    record = emitted(out);
    check_count(data, record.unsatisfied, "CNT_UNSAT cleared as a position landed");

    out = one.records[4].due();
    clear_at(REG_CNT_CORRECTED, out + 2, 0, data);
    record = emitted(out);
    check_count(data, record.corrected, "CNT_CORRECTED cleared as a position landed");

    out = one.records[5].due();
    w1c_at('1, out + 1, -1, data);
    record = emitted(out);
    check_bit(data, EVENT_UNSAT, record.unsatisfied != 0, "UNSAT cleared one cycle before a position landed");
    unsat_seen += record.unsatisfied != 0;

    clear_at(REG_CNT_CADENCE, line_event(one, 12, 17) + 3, -1, data);
    check_count(data, 1, "CNT_CADENCE cleared one cycle before an error landed");

    out = one.records[6].due();
    w1c_at('1, out + 1, 1, data);
    check_bit(data, EVENT_UNSAT, 0, "UNSAT cleared one cycle after a position landed");

    read_run(start + longint'(L_FRAME) * P_SLOT - 20);
  endtask

  // Second frame: APPLY of a W change, then reads through its errors
  task second_frame(dmg_tb_frame two, dmg_tb_set wider);
    longint    start = two.sof_cycle;
    bit [31:0] data;
    env.write(REG_CFG_W, 32'(wider.W), 4'hF, start + 10);
    env.shadow = wider;
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 0), '1, "before the APPLY", start + 36);
    env.apply_dec(start + 38);
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 0), '1, "after the APPLY", start + 40);
    read_run(start + longint'(L_FRAME) * P_SLOT - 20);
  endtask

  // Third frame: dropped for the W change, with two further drops
  task dropped_frame(dmg_tb_frame three, longint idle_at);
    longint    start = three.sof_cycle;
    bit [31:0] data;
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 0), '1, "before the drop", start - 3);
    w1c_at(32'(1) << EVENT_RECON_DROP, start + 2, 0, data);
    check_bit(data, EVENT_RECON_DROP, 1, "RECON_DROP cleared as a drop landed");
    env.expect_reg(REG_STATUS, env.status_word(1, 1, 0), '1, "after the drop", start + 5);
    env.expect_reg(REG_CNT_RECON_DROP, 1, '1, "first drop", start + 7);

    clear_at(REG_CNT_RECON_DROP, line_event(three, 2, 0) + 3, 0, data);
    check_count(data, 1, "CNT_RECON_DROP cleared as a drop landed");
    clear_at(REG_CNT_RECON_DROP, line_event(three, 6, 7) + 3, 1, data);
    check_count(data, 0, "CNT_RECON_DROP cleared one cycle after a drop landed");

    // The wait ends one cycle after the idle cycle
    env.expect_reg(REG_STATUS, env.status_word(1, 1, 0), '1, "in the idle cycle", idle_at);
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 1), '1, "after the idle cycle", idle_at + 2);
  endtask

  // A drop in the last cycle before idle lands with the idle event
  task last_drop(output dmg_tb_set narrow);
    dmg_tb_set   tight = fixed(5, 2, 16, 16);
    dmg_tb_frame one;
    dmg_tb_frame two;
    dmg_tb_frame lost;
    longint      idle_at;
    env.configure(tight);
    one = frame(tight, DATA_CODEWORD, 0, 1);
    one.shift = 20;
    env.send(one);
    two = frame(tight, DATA_CODEWORD);
    env.send(two);
    narrow   = tight.copy();
    narrow.W = 4;
    lost = frame(narrow, DATA_CODEWORD);
    lost.errors.push_back(error(ERR_SOF_INSIDE, tight.W + 1, 15));
    env.send(lost);
    env.took(tight);
    wait_scheduled(two);
    env.write(REG_CFG_W, 32'(narrow.W), 4'hF, two.sof_cycle + 20);
    env.shadow = narrow;
    env.apply_dec(two.sof_cycle + 24);
    wait_scheduled(lost);
    idle_at = lost.sof_cycle + longint'(tight.W + 2) * tight.P;
    dmg_tb_log::check(lost.fate == FATE_DROPPED_RECON && idle_at == env.line.idle_cycle(),
                      $sformatf("plan: frame %s, idle at %0d", lost.fate.name(), env.line.idle_cycle()));
    env.line.recon_expected += 1;
    env.expect_reg(REG_STATUS, env.status_word(1, 1, 0), '1, "waiting before the last drop", idle_at - 3);
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 1), '1, "idle with the last drop", idle_at + 1);
    env.expect_reg(REG_CNT_RECON_DROP, 2, '1, "both drops counted", idle_at + 3);

    env.send(frame(narrow, DATA_CODEWORD, 0, 1));
    env.took(narrow);
    env.wait_quiet();
  endtask

  task body();
    dmg_tb_set   base  = fixed(5, 2, P_SLOT, L_FRAME);
    dmg_tb_set   wider = base.copy();
    dmg_tb_set   fewer;
    dmg_tb_set   narrow;
    dmg_tb_frame one;
    dmg_tb_frame two;
    dmg_tb_frame three;
    dmg_tb_frame four;
    dmg_tb_frame five;
    dmg_tb_frame six;
    dmg_tb_frame last;
    longint      idle_at;
    longint      start;
    bit [31:0]   data;
    wider.W = 6;
    fewer   = wider.copy();
    fewer.I = 1;
    env.budget = 20_000;
    env.reset();
    env.configure(base);
    env.write(REG_IRQ_ENABLE, 32'h3F);

    // Two frames of random LLRs, so nearly every position is flagged UNSAT,
    // with cadence errors, then a frame lost to the W change and two more
    // starts of frame inside it
    one = frame(base, DATA_RANDOM, 0, 1);
    one.shift = 30;
    one.errors.push_back(error(ERR_EXTRA_BEAT, 1, 20));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 3, 18));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 5, 18));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 7, 16));
    one.errors.push_back(error(ERR_MISSING_BEAT, 10, 4));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 12, 17));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 15, 19));
    one.errors.push_back(error(ERR_EXTRA_BEAT, 18, 22));
    env.send(one);
    two = frame(base, DATA_RANDOM);
    two.errors.push_back(error(ERR_EXTRA_BEAT, 2, 19));
    two.errors.push_back(error(ERR_EXTRA_BEAT, 6, 20));
    two.errors.push_back(error(ERR_MISSING_BEAT, 11, 9));
    two.errors.push_back(error(ERR_EXTRA_BEAT, 16, 23));
    env.send(two);
    three = frame(wider, DATA_CODEWORD);
    three.errors.push_back(error(ERR_SOF_INSIDE, 2, 0));
    three.errors.push_back(error(ERR_SOF_INSIDE, 6, 7));
    env.send(three);
    env.took(base);

    wait_scheduled(one);
    start = one.sof_cycle;
    first_frame(one);
    wait_scheduled(two);
    dmg_tb_log::check(two.sof_cycle == follows(one), $sformatf("second frame at %0d", two.sof_cycle));
    second_frame(two, wider);
    wait_scheduled(three);
    dmg_tb_log::check(three.fate == FATE_DROPPED_RECON && three.sof_cycle == follows(two),
                      $sformatf("plan: third frame %s at %0d", three.fate.name(), three.sof_cycle));
    idle_at = three.sof_cycle + longint'(base.W + 2) * P_SLOT;
    dmg_tb_log::check(idle_at == env.line.idle_cycle(), $sformatf("plan: idle at %0d", env.line.idle_cycle()));
    dropped_frame(three, idle_at);

    // The two further drops are starts of frame inside the dropped frame
    env.line.recon_expected += 2;
    dmg_tb_log::check(unsat_seen > 0, "no UNSAT position met a W1C write");

    // Fourth frame takes the W change once idle; the fifth starts in the
    // idle cycle of the fourth, so DEC_IDLE is set for one cycle only
    four = frame(wider, DATA_RANDOM, 0, 1);
    four.shift = 40;
    env.send(four);
    five = frame(wider, DATA_CODEWORD, 0, 1);
    env.send(five);
    env.took(wider);
    wait_scheduled(four);
    start = four.sof_cycle;
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 1), '1, "before the take", start - 1);
    env.expect_reg(REG_STATUS, env.status_word(1, 0, 1), '1, "one cycle after the take", start + 1);
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 0), '1, "two cycles after the take", start + 3);
    expect_active(wider, "W change taken", start + 5);
    read_run(start + longint'(L_FRAME) * P_SLOT - 40);
    env.write(REG_CFG_I, 32'(fewer.I));
    env.shadow = fewer;

    wait_scheduled(five);
    idle_at = four.sof_cycle + longint'(L_FRAME - 1 + wider.W + 3) * P_SLOT;
    dmg_tb_log::check(five.sof_cycle == idle_at,
                      $sformatf("plan: fifth frame at %0d, the fourth idle at %0d", five.sof_cycle, idle_at));
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 0), '1, "before the idle cycle", idle_at - 1);
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 1), '1, "idle for one cycle", idle_at + 1);
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 0), '1, "busy again", idle_at + 3);

    // Sixth frame starts in the idle cycle of the fifth and takes a set
    // applied before it, against a W1C write of DEC_TAKE
    six = frame(fewer, DATA_CODEWORD, 0, 1);
    env.send(six);
    env.took(fewer);
    wait_scheduled(six);
    start = six.sof_cycle;
    env.write(REG_IRQ_STATUS, '1, 4'hF, start - 6);
    env.apply_dec(start - 3);
    w1c_at(32'(1) << EVENT_DEC_TAKE, start + 2, 0, data);
    check_bit(data, EVENT_DEC_TAKE, 1, "DEC_TAKE cleared as a take landed");
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 0), '1, "after the take", start + 5);
    expect_active(fewer, "set taken in the idle cycle", start + 7);
    env.wait_quiet();

    last_drop(narrow);

    // Counters from a clean start against the line plan and the latency checker
    env.write(REG_IRQ_STATUS, '1);
    for (int k = 0; k < 8; k++) env.write(REG_CNT_POSITIONS + 12'(4 * k), 0);
    env.latency.emitted_since_clear = 0;
    env.line.cadence_expected       = 0;
    env.line.recon_expected         = 0;
    last = frame(narrow, DATA_CODEWORD, 0, 1);
    last.errors.push_back(error(ERR_MISSING_BEAT, 4, 5));
    env.send(last);
    env.wait_quiet();
    env.expect_reg(REG_IRQ_STATUS, 32'(1) << EVENT_CADENCE, '1, "IRQ_STATUS after the last frame");
    env.expect_reg(REG_STATUS, env.status_word(0, 0, 1), '1, "STATUS after the last frame");
    env.check_counters("counters");
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_counters_test(string name, dmg_tb_env env);
  dmg_t_counters counters;
  case (name)
    "t_counters": begin counters = new(env); return counters; end
    default:      return make_tables_test(name, env);
  endcase
endfunction
