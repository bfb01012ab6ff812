// =============================================================================
// dmg_tb_tests_claim.svh : claim of a pending set by a dropped frame
// =============================================================================

// -----------------------------------------------------------------------------
// t_sync_claim: marked drops, the wait for idle, APPLY during a claim
// -----------------------------------------------------------------------------
class dmg_t_sync_claim extends dmg_tb_extra_test;
  dmg_tb_set home;

  function new(dmg_tb_env env);
    super.new("t_sync_claim", env);
  endfunction

  // Register reads carry no expectation here, because the scoreboard compares
  // every access with the model
  task look(bit [11:0] addr, string what, longint at = -1);
    bit [31:0] data;
    env.read(addr, data, 0, at);
    dmg_tb_log::note($sformatf("%s: 0x%03h read 0x%08h in cycle %0d", what, addr, data, env.apb.last_access));
  endtask

  task registers(string what, longint at = -1);
    look(REG_STATUS,         what, at);
    look(REG_CNT_RECON_DROP, what, at < 0 ? at : at + 3);
    look(REG_DEC_ACTIVE,     what, at < 0 ? at : at + 6);
    look(REG_DEC_ACTIVE_L,   what, at < 0 ? at : at + 9);
    look(REG_IRQ_STATUS,     what, at < 0 ? at : at + 12);
  endtask

  // Another W or P, with L = 16 so that a dropped frame ends inside the wait
  function dmg_tb_set change_of(dmg_tb_set from, int w, int p);
    dmg_tb_set set = variant(from, w, p);
    set.L = 16;
    if (set.code() != STATUS_OK) dmg_tb_log::fail($sformatf("test plan set %s does not fit", set.describe()));
    return set;
  endfunction

  // IRQ_ENABLE holds RECON_DROP and DEC_TAKE. RECON_DROP is cleared after the
  // last drop of a case, so that irq rises again exactly at the take.
  task clear_drop(longint at = -1);
    env.write(REG_IRQ_STATUS, 32'(1) << EVENT_RECON_DROP, 4'hF, at);
  endtask

  function void planned(dmg_tb_frame one, fate_e fate, string what);
    dmg_tb_log::check(one.fate == fate, $sformatf("plan: %s is %s, expected %s", what, one.fate.name(),
                                                  fate.name()));
  endfunction

  function void before_idle(dmg_tb_frame one, longint idle_at, string what);
    dmg_tb_log::check(one.sof_cycle < idle_at, $sformatf("plan: %s starts in cycle %0d, idle from %0d",
                                                         what, one.sof_cycle, idle_at));
  endfunction

  // Home set taken at idle by a marked frame, counters and IRQ_STATUS
  // cleared, SYNC_SET as asked
  task start_case(int number, bit sync);
    dmg_tb_frame one;
    dmg_tb_log::note($sformatf("case %0d", number));
    env.write(REG_IRQ_STATUS, 32'h3F);
    env.write(REG_CTRL, 32'h7);
    env.configure(home);
    one = frame(home, DATA_CODEWORD, 0, 1);
    one.new_set = 1;
    env.send(one);
    env.wait_started(one);
    env.took(home);
    env.wait_quiet();
    env.check_counters($sformatf("home set before case %0d", number));
    env.write(REG_IRQ_STATUS, 32'h3F);
    if (!sync) env.write(REG_CTRL, 32'h3);
  endtask

  // ---------------------------------------------------------------------------
  // Case 1: marked frame dropped at the change
  // ---------------------------------------------------------------------------
  task claim_at_change();
    dmg_tb_set   next = change_of(home, 6, -1);
    dmg_tb_frame old;
    dmg_tb_frame marked;
    dmg_tb_frame plain;
    dmg_tb_frame taker;
    longint      idle_at;
    start_case(1, 1);

    old = frame(home, DATA_CODEWORD, 0, 1);
    env.send(old);
    env.wait_started(old);
    env.configure(next);
    marked = frame(next, DATA_CODEWORD);
    marked.new_set = 1;
    env.send(marked);
    plain = frame(next, DATA_CODEWORD);
    env.send(plain);
    taker = frame(next, DATA_CODEWORD, 0, 1);
    env.send(taker);
    env.send(frame(next, env.any_data()));

    env.wait_started(marked);
    planned(marked, FATE_DROPPED_RECON, "case 1 marked frame while busy");
    idle_at = env.line.idle_cycle();
    registers("case 1 after the marked drop", marked.sof_cycle + home.P);

    env.wait_started(plain);
    planned(plain, FATE_DROPPED_RECON, "case 1 unmarked frame in the wait");
    before_idle(plain, idle_at, "case 1 unmarked frame in the wait");
    look(REG_STATUS, "case 1 after the unmarked drop", plain.sof_cycle + home.P);
    look(REG_CNT_RECON_DROP, "case 1 after the unmarked drop", plain.sof_cycle + home.P + 4);
    look(REG_STATUS, "case 1 in the idle cycle", idle_at);
    look(REG_STATUS, "case 1 after the idle cycle", idle_at + 3);
    clear_drop(idle_at + 6);

    env.wait_started(taker);
    planned(taker, FATE_ACCEPTED, "case 1 unmarked frame at idle");
    env.took(next);
    registers("case 1 after the unmarked frame at idle", taker.sof_cycle + next.P);
    env.wait_quiet();
    registers("case 1 quiet");
    env.check_counters("case 1");
  endtask

  // ---------------------------------------------------------------------------
  // Case 2: SYNC_SET set in the wait, marked frame dropped in the wait
  // ---------------------------------------------------------------------------
  task claim_in_wait();
    dmg_tb_set   next = change_of(home, 8, -1);
    dmg_tb_frame old;
    dmg_tb_frame plain;
    dmg_tb_frame marked;
    dmg_tb_frame taker;
    longint      idle_at;
    start_case(2, 0);

    old = frame(home, DATA_CODEWORD, 0, 1);
    env.send(old);
    env.wait_started(old);
    env.configure(next);
    plain = frame(next, DATA_CODEWORD);
    env.send(plain);
    marked = frame(next, DATA_CODEWORD);
    marked.new_set = 1;
    env.send(marked);
    taker = frame(next, DATA_CODEWORD, 0, 1);
    env.send(taker);
    env.send(frame(next, env.any_data()));

    env.wait_started(plain);
    planned(plain, FATE_DROPPED_RECON, "case 2 unmarked frame while busy");
    idle_at = env.line.idle_cycle();
    registers("case 2 after the drop with SYNC_SET = 0", plain.sof_cycle + home.P);
    env.write(REG_CTRL, 32'h7, 4'hF, plain.sof_cycle + 3 * home.P);

    env.wait_started(marked);
    planned(marked, FATE_DROPPED_RECON, "case 2 marked frame in the wait");
    before_idle(marked, idle_at, "case 2 marked frame in the wait");
    registers("case 2 after the marked drop in the wait", marked.sof_cycle + 4);
    look(REG_STATUS, "case 2 in the idle cycle", idle_at);
    look(REG_STATUS, "case 2 after the idle cycle", idle_at + 3);
    clear_drop(idle_at + 6);

    env.wait_started(taker);
    planned(taker, FATE_ACCEPTED, "case 2 unmarked frame at idle");
    env.took(next);
    registers("case 2 after the unmarked frame at idle", taker.sof_cycle + next.P);
    env.wait_quiet();
    registers("case 2 quiet");
    env.check_counters("case 2");
  endtask

  // ---------------------------------------------------------------------------
  // Case 3: no claim, the set waits for a marked frame at idle
  // ---------------------------------------------------------------------------
  // The frame dropped with SYNC_SET = 0 is marked, because such a drop must
  // not claim the set either.
  task no_claim();
    dmg_tb_set   next = change_of(home, 10, -1);
    dmg_tb_frame old;
    dmg_tb_frame marked;
    dmg_tb_frame stays;
    dmg_tb_frame taker;
    longint      idle_at;
    start_case(3, 0);

    old = frame(home, DATA_CODEWORD, 0, 1);
    env.send(old);
    env.wait_started(old);
    env.configure(next);
    marked = frame(next, DATA_CODEWORD);
    marked.new_set = 1;
    env.send(marked);
    stays = frame(home, DATA_CODEWORD, 0, 1);
    env.send(stays);

    env.wait_started(marked);
    planned(marked, FATE_DROPPED_RECON, "case 3 marked frame while busy with SYNC_SET = 0");
    idle_at = env.line.idle_cycle();
    registers("case 3 after the marked drop with SYNC_SET = 0", marked.sof_cycle + home.P);
    env.write(REG_CTRL, 32'h7, 4'hF, marked.sof_cycle + 3 * home.P);
    look(REG_STATUS, "case 3 one slot before idle", idle_at - home.P);
    clear_drop(idle_at - home.P + 3);

    env.wait_started(stays);
    planned(stays, FATE_ACCEPTED, "case 3 unmarked frame at idle");
    dmg_tb_log::check(stays.sof_cycle == idle_at,
                      $sformatf("plan: case 3 unmarked frame starts in cycle %0d, idle from %0d",
                                stays.sof_cycle, idle_at));
    registers("case 3 after the unmarked frame at idle", stays.sof_cycle + home.P);

    taker = frame(next, DATA_CODEWORD, 0, 1);
    taker.new_set = 1;
    env.send(taker);
    env.send(frame(next, env.any_data()));
    env.wait_started(taker);
    planned(taker, FATE_ACCEPTED, "case 3 marked frame at idle");
    env.took(next);
    registers("case 3 after the marked frame at idle", taker.sof_cycle + next.P);
    env.wait_quiet();
    registers("case 3 quiet");
    env.check_counters("case 3");
  endtask

  // ---------------------------------------------------------------------------
  // Case 4: APPLY_DEC while the claim stands
  // ---------------------------------------------------------------------------
  task apply_in_claim();
    dmg_tb_set   first  = change_of(home, 6, -1);
    dmg_tb_set   second = change_of(home, 8, 24);
    dmg_tb_frame old;
    dmg_tb_frame marked;
    dmg_tb_frame taker;
    longint      idle_at;
    start_case(4, 1);

    old = frame(home, DATA_CODEWORD, 0, 1);
    env.send(old);
    env.wait_started(old);
    env.configure(first);
    marked = frame(first, DATA_CODEWORD);
    marked.new_set = 1;
    env.send(marked);
    taker = frame(second, DATA_CODEWORD, 0, 1);
    env.send(taker);
    env.send(frame(second, env.any_data()));

    env.wait_started(marked);
    planned(marked, FATE_DROPPED_RECON, "case 4 marked frame while busy");
    idle_at = env.line.idle_cycle();
    registers("case 4 after the marked drop", marked.sof_cycle + home.P);
    env.configure(second, 0);
    env.apply_dec();
    dmg_tb_log::check(env.apb.last_access < idle_at,
                      $sformatf("plan: case 4 APPLY_DEC in cycle %0d, idle from %0d", env.apb.last_access,
                                idle_at));
    registers("case 4 after APPLY_DEC in the claim");
    clear_drop();

    env.wait_started(taker);
    planned(taker, FATE_ACCEPTED, "case 4 unmarked frame at idle");
    env.took(second);
    registers("case 4 after the unmarked frame at idle", taker.sof_cycle + second.P);
    env.wait_quiet();
    registers("case 4 quiet");
    env.check_counters("case 4");
  endtask

  task body();
    env.budget = 60_000;
    env.reset();
    env.capability();

    // The marked frame of case 2 lands in the wait only when W + 3 exceeds
    // the 17 slots from the change to the next frame
    if (dmg_tb_set::w_most < 15) begin
      dmg_tb_log::fail($sformatf("t_sync_claim needs W = 15 or more, the build allows %0d",
                                 dmg_tb_set::w_most));
      return;
    end
    home = fixed(dmg_tb_set::w_most, 2, 20, 16);
    env.write(REG_IRQ_ENABLE, (32'(1) << EVENT_RECON_DROP) | (32'(1) << EVENT_DEC_TAKE));

    claim_at_change();
    claim_in_wait();
    no_claim();
    apply_in_claim();
    env.write(REG_CTRL, 32'h3);
  endtask
endclass

// -----------------------------------------------------------------------------
// Selection by name
// -----------------------------------------------------------------------------
function automatic dmg_tb_test make_claim_test(string name, dmg_tb_env env);
  dmg_t_sync_claim sync_claim;
  case (name)
    "t_sync_claim": begin sync_claim = new(env); return sync_claim; end
    default:        return null;
  endcase
endfunction
