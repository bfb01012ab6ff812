==========================================
Deming-LDPC Test Plan
==========================================

.. Ruled banner: test_plan.rst : tests, cover points and encoder cases

1 Approach
==========

Every top-level test drives ``dmg_rx_top``, or ``dmg_codec_top`` on the
variant A build, from its ports and compares every output beat, its cycle,
TUSER and TLAST, ``s_info_tready`` in every cycle, ``irq`` and every APB
read with the reference model (``dv/model``), which was written from the
Deming-LDPC Codec Specification and the Deming-LDPC Interface without the
RTL. A latency checker that does not use the model expects the first beat
of every accepted position exactly (W+2)·P cycles after its reference cycle,
once and in order. A cycle watchdog ends a test that runs past its budget.
The model lands every register change in the cycle given by the
Deming-LDPC Interface, section 4.6, so reads taken while frames are in flight
are compared as exactly as reads of an idle decoder.

The model itself is checked against two independent implementations: its
encoder against the galois H check of ``dv/scripts/dmg_code.py``, and its
windowed decoder against the NumPy port in ``dv/scripts/dmg_ber.py``, bit
for bit on the exited posteriors (``xcheck`` runs of ``make test``). The
model self-test runs the cycle model of the streaming encoder at T = 1 to
4 with paused information, late beats and TLAST errors, and checks every
frame it codes for H·c = 0 and against the offline encoder. It runs frames
of J = 3 and J = 4 back to back and checks them against a column-by-column
H and syndrome of its own, built apart from the model's encoder.

On the variant A build three checkers work without the model. The coded
monitor checks that every frame starts on the grid and no earlier than the
Codec Specification, section 11.4, allows. It places every coded beat from
its frame's start and compares the information column of every position
with the information sent, where a beat taken after its cutoff or after an
early TLAST is zero. It writes
every coded frame to ``coded_NNN.txt`` in the run's folder, and the run
passes only when ``dv/scripts/dmg_code.py`` finds H·c = 0 and the
reference parity in every one of them. When a test loops the coded output
back into the line input, one cycle later and with the LLR sign flipped
where the coded bit is 1, the hard-decision monitor compares every decision
of every looped frame with the information, lane i of beat k against bit
k·M/4 + i. A frame looped at a constant magnitude is compared beat by beat.
A frame looped through a noise case is compared once its last position is
out, and only when no position carried UNSAT, because decoding may fail at
the Eb/N0 of the case. Its UNSAT flags are compared with the model on every
beat. The monitor prints how many such frames it compared, and
t_codec_random fails when that is fewer than ``+COMPARED`` asks for. It
draws its sets (I = 1 among them) and the noise case at random, so without
the plusarg it expects none. Every variant A test also keeps the encoder
busy with random frames unless it drives the information input itself, so
t1_smoke and t_regs exercise the encoder too.

Unit testbenches with their own behavioural references cover the hardest
units: the row processor with its check units, the QSN shifter, the
delta write-back with the LLR store, the message store, the exit unit, the
register file and the control path.

2 Top-Level Tests
=================

The tests below run from ``dv/tests.list`` on fixed seeds, mostly at
M = 32, with smoke and target runs at M = 256, and random runs and t_regs
at M = 8.

================ ===================================================================== ==================
Test             Stimulus                                                              Specification
================ ===================================================================== ==================
t1_smoke         reset set with T = 1, two codeword frames                             5, 6, 7
t_all_t          T = 1 to 4 with random tables and fitting W, I, P, L and J            3, 5
t_tables         T = 1 to 4, each on its own grid against the shipped, random, zero,   3, 8.1, 8.2
                 M−1 and all-equal table, switched back to back at frame
                 boundaries, then one frame of L = 128 to 511
t_random         random fitting sets with J drawn, noisy frames at several Eb/N0,      5, 6, 8
                 gaps
t_corners        first row blocks and tails, shifts 0 and M−1, equal tables,           5, 6, 7
                 saturated and zero LLRs, P = 16 and 17, W = 4 with I = 1,
                 L = 16 with W = 8, W = 8 with I = 8, a start of frame while the
                 previous frame is in the window
t_target         64 back-to-back frames of L = 64 at W = 6, I = 2, P = 16 and again    5.3
                 at the reset set, no slot dropped, latency min and max reported
t_cadence        every cadence error of 9.1, also next to a frame boundary             9.1
t_reconfig       APPLY in mid-frame changing the table, I, W or P, gap-free and        8
                 with a gap, APPLY in the cycle of a start of frame
t_reset          reset in mid-traffic at the reset set and at a restored set, an       8.4, 10
                 ignored access phase, a setup phase and a start of frame in the
                 first cycle after reset
t_regs           every register (VERSION, CFG_J, CFG_ES and CNT_SKIP included),        Interface 3, 4
                 PSTRB, PSLVERR on unlisted addresses and on writes to every
                 read-only register, W1C, counter clears against increments,
                 every refusal code, APPLY while pending
t_counters       counters, STATUS and IRQ_STATUS read back to back through cadence     Interface 3, 4.6
                 errors, UNSAT positions and reconfiguration drops, clearing and
                 W1C writes one cycle before, with and after an event, a start of
                 frame in the idle cycle, a drop in the last cycle before idle
t_random_init    the design starts from random flop values                             10
t_sync_set       SYNC_SET with and without the new-set bit, W or P changes             8.2, 8.3
t_sync_claim     claim of a pending set by a marked frame dropped at a W change or in  8.3
                 the wait, none with SYNC_SET = 0, APPLY_DEC while the claim stands
t_dec_enable     DEC_EN cleared with a frame in flight and set again                   Interface 4.5
t_apply_race     APPLY_DEC one cycle before, in and after the start-of-frame cycle,    Interface 4.1, 4.2
                 with and without a pending set
t_m8             random fitting sets with J drawn at M = 8                             5, 6
t_j_change       APPLY_DEC of another J at a random cycle inside a frame, J 4 to 3     3, 8.1, 8.2
                 and 3 to 4 back to back and after one or two empty slots, J alone
                 and J with L, I and T, DEC_ACTIVE read inside the frame and after
                 the next start of frame
t_j_back_to_back frames of J = 4, 3, 4, 3 and 4 back to back at L = 16, W = 8,         3, 8.1
                 P = 16 and T = 3, 3, 1, 4 and 2, each set applied inside the frame
                 before, every start and APPLY cycle checked
t_j_tails        (3,6) frames at L = 16 and 512 on the recommended table, a missing    3, 4, 9.1
                 beat of position L−3 and early tail beats of positions L−2 and
                 L−1, early TLAST in a tail, L = 512 taken back to back
t_j_first_blocks (3,6) frames whose positions 0 to 2 carry flipped, weak, random or    3, 7.2
                 zero values, on the recommended and random tables with I = 1 and
                 2, clean codewords with CNT_UNSAT and CNT_UNSAT_POS read as zero
t_j_shifts       J = 3 with shifts all 0 (T = 1), all M−1 (T = 2) and all equal        3
                 (T = 3 and 4), codeword, saturated, random and zero frames back
                 to back
t_j_llr          J = 3 with saturated codewords, every value +31, −32 or 0, zero       6, 7
                 values in the first and tail positions only, and saturated values
                 against the codeword's sign, at L = 16 and 64
t_j_reset        reset inside a (3,6) frame, a CFG_J read set up in the first cycle    8.4, 10,
                 after it, (3,6) frames at exact latency after it, then a reset-set    Interface 5
                 start of frame and a CFG_J write in the first cycle after a reset
t_j_regs         CFG_J reset value 4, read and write of every value, bits above 2:0    Interface 3,
                 and byte strobes, APPLY_DEC refusing J = 0, 1, 2, 5, 6 and 7 with     Codec 9.2
                 J_RANGE (8), each earlier code winning over a bad J, a pending set
                 kept by a J_RANGE refusal, DEC_ACTIVE and on variant A ENC_ACTIVE
                 bits 14:12, APPLY_ENC refusing J, VERSION 0x00000104
================ ===================================================================== ==================

The variant A tests below run on the variant A build (the word ``codec`` in
``dv/tests.list``), mostly at M = 32, with one run at M = 256 and two at
M = 8. t1_smoke, t_regs, t_j_regs and t_j_reset also run on that build,
t_regs and t_j_regs at M = 32 and 8. Every information beat is held until
TREADY takes it, with random pauses between and inside frames.

================ ===================================================================== ==================
Test             Stimulus                                                              Specification
================ ===================================================================== ==================
t_codec_walk     a random set on both sides, walking-one frames and one random         3, 4, 7.4, 11
                 frame looped into the decoder, every decision compared
t_codec_tlast    late beats inside a frame and in its last information position,       11.6, 11.7
                 early TLAST also on the first beat, missing TLAST with 1 to 12
                 excess beats, an early and a due TLAST on a late beat
t_codec_reset    reset with the encoder, the buffer and the decoder busy, with a       10, 11.8,
                 full buffer, after a late beat and while excess beats are dropped,    Interface 5
                 then an APB read set up, an information beat and a line start of
                 frame in the first cycle after it
t_codec_random   random sets with J drawn for APPLY_ENC and APPLY_DEC (together or     8.3, 11.4,
                 apart), applied at a frame boundary or inside the last frame of the   11.8
                 set before, random, walking and faulty frames looped with SYNC_SET
                 through a constant magnitude or a noise case, ENC_EN low for a
                 while between frames
t_codec_regs     encoder registers after reset, every refusal code of APPLY_ENC and    11.4, 11.8,
                 of both APPLY bits, APPLY_ENC while pending, ENC_EN = 0 holding       Interface 3, 4.7
                 the first beat and releasing it one cycle after the write,
                 APPLY_ENC in and one cycle before the cycle of a first beat
t_codec_j_change J = 4, 3, 4, 3 and 4 applied with APPLY_ENC and APPLY_DEC inside the  3, 8.3, 11.4,
                 last frame of the set before (the last change at a frame boundary     11.5
                 after the coded output went quiet), frames looped with SYNC_SET,
                 ENC_ACTIVE read inside the frame and after the take
t_codec_j_tails  (3,6) frames at L = 16 and 512 with TLAST due on beat 3 of position   4, 11.5,
                 L−3, early inside the frame and one beat before the due beat,         11.7
                 missing with 1 to 8 excess beats, and a late beat on position L−3
================ ===================================================================== ==================

The circulant-size tests below run on both builds as listed in
``dv/tests.list``, mostly at M = 32 with runs at M = 256 and 8. The random
runs marked ``+ZRANDOM=1`` draw Z with the rest of the set, and every other
line keeps Z = M. Tables in use are drawn below Z.

================ ===================================================================== ==================
Test             Stimulus                                                              Specification
================ ===================================================================== ==================
t_z_change       a Z change applied inside a frame, taken at the next frame boundary,  2, 8.1, 8.2
                 on a gap-free link
t_z_back_to_back frames of every Z back to back, Z going up and down with no idle      4, 5.1, 8.1
                 gap, at P = 16 and P = 12
t_z_shifts       shifts 0 and Z−1 in every entry in use, at each Z                     3, 6.3
t_z_tails        tail positions at each Z and both J, on both variants                 4, 5.3, 7.4
t_z_target       W = 8, I = 1, P = 8 at Z = M/2 and M/4, back to back, exact           2, 5.1, 5.3
                 latency, and the slot-drop run over 64 frames at Z = M/2
t_z_codes        Z_RANGE, SHIFT_RANGE with an entry in use at Z and an unused entry    9.2
                 above Z accepted, FIT_BEATS, P = 8 accepted and P = 7 refused, the
                 first failed rule of sets that fail several, on both sides
t_z_cadence      a beat at cycle 4Q, a tail beat at cycle 2Q−1, TLAST misplaced or     9.1
                 missing, missing beats, at Z below M
t_z_reset        reset in mid-traffic at Z below M, an APB access and a start of       10,
                 frame in the first cycle after it                                     Interface 5
t_z_codec_change encoder frames of every Z back to back, APPLY_ENC inside the frame    11.2, 11.4
t_z_codec_tlast  late information beats and TLAST errors under the cutoff of slot      11.2, 11.6,
                 s at cycle P−2 of slot s−2, at each Z                                 11.7
t_z_codec_stall  the information input held still for several slots inside a running   11.2, 11.6
                 frame at every Z, at least 2Q late beats counted
t_z_long_period  Q = 2 at P = 17 with exact latency, then every Z back to back at a    2, 5.1
                 random P from 24 to 80
t_z_top_period   every Z at P = 255                                                    2, 5.1
================ ===================================================================== ==================

The tests below cover the second row processor. They run at M = 32, with
runs at M = 8, on the R = 2 build unless noted. Each test reads CAPABILITY
after its first reset and sizes its sets from R and W_MAX, and the tests
that need two processors fail at once when CAPABILITY gives R = 1. The
random runs of both variants on these lines draw W up to W_MAX, with the
fit rules of Codec Specification, section 2, at N = ⌈W/R⌉. Every drawn set
must pass those rules, and a drawn set that the bench's own refusal rules
would refuse fails the run. On variant A each test ends with information
frames through the encoder at some of its sets (two frames of each set,
one frame in t_r_regs), taken by APPLY_ENC alone, so that ENC_ACTIVE is
read at the last of them and every coded frame is dumped for the H check.

================ ===================================================================== ==================
Test             Stimulus                                                              Specification
================ ===================================================================== ==================
t_r_pairs        W = 4 and W = 5 at P = 8 with I = 1 and at P = 16 with I = 3, three   5.1, 6.4
                 frames back to back on each, the second and third on a new table
t_r_odd_w        odd W at the largest I that fits (W_MAX−1 at P = 40, W = 5 at         2, 5.1, 9.2
                 P = 41 with I = 8, two drawn), one more iteration refused with
                 FIT_SLOT or FIT_WB
t_r_rails        frames of +31 everywhere, −31 everywhere and saturated codewords      6.1, 6.4
                 with one sign in 32 flipped, at W = 8, 7 and W_MAX with J = 4, the
                 soft output required to reach both +127 and −127 (variant B)
t_r_contexts     nine frames of L = 16 at W = 16, P = 16 back to back, the table, I,   8.1
                 Z or J changed at every frame, three frames required in flight
t_target         the slot-drop run at W = 16, I = 2, P = 16 over 64 frames, latency    5.3
                 exactly (W+2)·P
t_r_reset        reset inside a W = 16 frame with an access phase set up in reset,     10,
                 then a start of frame and a CFG_W write set up in the first cycle     Interface 5
                 after a second reset, W = 16 restored after each
t_r_regs         CAPABILITY, VERSION 0x00000104, PARAM with W_MAX mod 16, CFG_W        Interface 3.2,
                 bits 4:0, W = 16, 9, 15 and 8 applied and read back in DEC_ACTIVE     Codec 9.2
                 with W[4] in bit 11, W = 17 and 31 refused (at R = 1 W = 9 to 16
                 as well), on both builds and both R
================ ===================================================================== ==================

Lines with the word ``r1`` run at R = 1: t1_smoke and t_regs on both
variants, t_random, t_codec_random, t_corners, t_target at W = 6, t_r_regs on
both variants, t_codec_walk and t_codec_reset. Every other line runs at
R = 2. t_random, t_codec_random, t_m8, t_corners, t_target, t_regs,
t_codec_regs and t_j_regs read CAPABILITY, so their refusal cases and draws
follow the build. Random tables fill every phase below T, and a random phase is drawn
again until its two columns differ at some offset below J. t_codec_random
draws only random and shipped tables, because it compares the decoded
information with the information sent, and a table whose two columns meet
the same checks has codewords of weight 2.

Early stopping (Codec Specification, section 12) is covered by the tests
below, on both variants at M = 32 unless noted. Every test reads CAPABILITY
and sizes its sets from it, and t_es_mixed and t_es_pending fail at once on a
build of one row processor. With ES = 0 the decoder must behave as in release
1.3, so every line of the earlier releases runs unchanged: a bench that writes
no set of ES = 1 makes the register accesses of release 1.3 and never writes
CFG_ES or reads CNT_SKIP.

================ ===================================================================== ==================
Test             Stimulus                                                              Specification
================ ===================================================================== ==================
t_es_clean       noise-free frames of ES = 1 (codeword and saturated): one frame of    12.2 to 12.4,
                 L = 64 at the reset set, where every row block from position 8 to     Interface 3.2
                 L−9 must be skipped 13 times of 16 at R = 2 in both the skip plan
                 and the model; W = W_MAX with I = 2; W = 8, I = 3, P = 16 (L11);
                 I = 1, where skips fall in the slots after the first; W = 8, I = 8 on
                 the shortest fitting slot; the W_MAX set again with ES = 0
t_es_entering    noise-free frames at W = W_MAX with I = 1 at P = 8 (Z = M/2) and with 12.2, 12.3 (L12)
                 I = 2 at P = 16, where the first visit of every entering row block
                 must run in the model and in the design
t_es_mixed       nine frames of L = 16 at W = 16, I = 2, P = 16 back to back with ES   8.1, 12.1 to 12.3
                 set and clear next to each other in both orders, three in flight,
                 CNT_SKIP read in a drawn cycle of seven frames; then ES set and
                 cleared by an APPLY_DEC inside a frame of L = 48, taken by the next
                 frame, DEC_ACTIVE bit 15 read inside the frame and after the boundary
t_es_zero        codewords of ES = 1 with a channel value of 0 in a parity bit of      12.1 (L8)
                 every position at W = W_MAX, I = 2, then one zero in a drawn
                 position at I = 2 and two at I = 4; a bit must be lost to the read
                 of the zero
t_es_flip        a frame of ES = 1 at W = 4, I = 8 on the all-zero table with every    12.1 (L7)
                 lane alike, strong values and weak or wrong bits around one position,
                 drawn until a model of its own loses a bit to a visit of satisfied
                 read whose write-back flips a decision; the same count on the line
t_es_wake        a saturated codeword at the reset set, then the same set with one     12.1, 12.2 (L13)
                 parity bit at 31 against the codeword sign, whose first visit
                 changes only its magnitude, and one at 30, whose first visit writes
                 exactly 0; row blocks x−3 to x−1 must be skipped fewer times than in
                 the clean frame
t_es_pending     saturated codewords at the reset set with one weak wrong parity bit   12.3 (L10)
                 at position x, whose first visit flips it while row block x−1, its
                 pair partner, is settled; the pass-1 skip of x−1 must be refused by
                 the pending term, then ``+FRAMES`` noisy frames at I = 8
t_es_reset       reset inside a frame of ES = 1 at W = W_MAX after a CNT_SKIP read, an 10, 12.2,
                 access phase set up in reset, CNT_SKIP, CFG_ES and DEC_ACTIVE after   Interface 5
                 it, then a start of frame and a CFG_ES write set up in the first
                 cycle after a second reset, the written ES applied after it
t_es_regs        CFG_ES reset value, bit 0 alone, byte strobes, VERSION 0x00000105,    Interface 3,
                 CNT_SKIP cleared while idle and by writes without strobes one cycle   4.6
                 before, in and after the cycle of an increment, DEC_ACTIVE bit 15, no
                 IRQ_STATUS bit or ``irq`` from skips, and on variant A ENC_ACTIVE bit
                 15; also at M = 256
================ ===================================================================== ==================

The scoreboard compares every CNT_SKIP read with the model, as it does every
other read. The bench also predicts every issue apart from the model. The
skip plan lays out the issues of each slot from the slot timing and, for
traffic in which no visit disturbs, applies the rules of sections 12.2 and
12.3: a row block settles F = 6 cycles after each of its visits, loses its
bit at a reconfiguration drop, and is skipped when its frame has ES = 1, its
bit is set and no visit of a neighbour was issued from c−6 to c−5. A frame of
codeword or saturated data without errors never disturbs. Once any other
frame has entered a grid that holds a row block of ES = 1, the plan of that
grid is inexact, and only the model is compared. Where the plan is exact, the
bench compares every issue and skip of the model cycle by cycle, CNT_SKIP at
every counter check, every CNT_SKIP read during traffic against the skips
whose increments landed three cycles after their issue, the skips of every
frame and of every row block, and the skips that the pending term refused.
For every whole frame the model's issued and skipped row blocks must add up
to W·I·L.

The issue probe (``dv/tb/dmg_tb_issue_probe.sv``) is bound into the testbench
top of the RTL builds. It counts, at every falling clock edge out of reset,
the cycles in which ``u_dut.u_core.g_processor[p].u_row_processor.issue.valid``
is high for p = 0 to R−1. These and the four encoder registers that the
parity probe reads on variant A (below) are the only internal names that
the testbench reads.
That register holds an issue in the cycle after its slot cycle. In every
cycle of a test with early stopping, the valid issue of each processor must
match the model's issue of the cycle before, and at every counter check the
count of each processor since the last check must equal the model's valid
issues and, where exact, the skip plan's. A reset restarts the comparison at
its release, because issues cut off by a reset differ between the pipelines
of the design and the model. The netlist runs bind no probe, and a check of
the counts fails there.

The random runs marked ``+ESRANDOM=1`` draw ES with the rest of each set
(lb_z_back_to_back for each of its sets), except one set of each run,
picked at random, which takes ES = 1. lb_pauses draws a single set, so that
set always takes it. The picked set is applied and decodes frames in every
test that takes the plusarg. Its first frame in t_random is a codeword that
starts once the decoder is idle, so that no reconfiguration drop can lose
it and its data is neither random nor noisy. Its first frame in
t_codec_random is looped at a constant magnitude whatever the noise case.
Every set of lb_z_back_to_back is applied and decodes its frame, and the
links of lb_pauses 194 and lb_z_back_to_back 195 carry no noise. A run with
the plusarg fails when the model, or the far model on a link, skipped no
issue. Without the plusarg no set is picked and no value is drawn for it.
The early stopping lines of ``dv/tests.list`` are listed below with their
reasons, and t_random 243 among the puncturing lines also takes the
plusarg.

===================== ============ ==================================================================
Line                  Bench        Reason
===================== ============ ==================================================================
t_es_clean 161        B            the 13 of 16 figure and every noise-free case, issue by issue
t_es_clean 162        A            the same on variant A, with ENC_ACTIVE bit 15
t_es_clean 163        B, M = 8     the smallest build, where the lanes of a bank are fewest
t_es_clean 177        A, M = 256   the shipped M
t_es_clean 164        B, R = 1     one processor, with no pair partner
t_es_entering 178,179 B, A         L12, the first visit of an entering row block at W_MAX
t_es_mixed 165, 166   B, A         ES mixed in the window, split pairs, mid-frame ES change
t_es_zero 167, 168    B, A         L8, a read of a posterior of 0
t_es_flip 169, 170    B, A         L7, a flip after satisfied reads
t_es_wake 182, 183    B, A         L13, a change of magnitude alone and a write of exactly 0
t_es_pending 5, 184   B, A         L10, a pending pair partner, then noise at I = 8
t_es_reset 172, 173   B, A         reset in mid-traffic with ES = 1 and the first cycle after it
t_es_regs 174, 175    B, A         register rules of CFG_ES and CNT_SKIP
t_es_regs 176         B, M = 256   the shipped M, one frame at W = 16
t_random 171          B            drawn sets with ES, noise and set changes
t_codec_random 185    A            drawn sets with ES through the encoder loop and SYNC_SET
t_codec_random 181    A            the stimulus of 185 on another draw
lb_pauses 194         loopback     ES drawn on a link, far variant B
lb_z_back_to_back 195 loopback     ES drawn per frame with Z, far variant A
===================== ============ ==================================================================

Puncturing (Codec Specification, section 13) is covered by the tests below.
With every mask 0 the block must behave as in release 1.5, so every line of
the earlier releases runs unchanged: a bench that draws no masks never
writes CFG_PM. Among the earlier tests, t_regs writes DEC_ACTIVE_PM and
ENC_ACTIVE_PM with the read-only registers, which must answer PSLVERR, and
its unlisted addresses no longer include 0x054 to 0x05C. Every variant A
test that reads ENC_ACTIVE after a take reads ENC_ACTIVE_PM with it (0
without masks), and t_codec_reset reads CFG_PM and ENC_ACTIVE_PM as 0 after
reset.

The variant B tests below run at M = 32, and t_pm_family also at M = 256.

================= ==================================================================== ==================
Test              Stimulus                                                             Specification
================= ==================================================================== ==================
t_pm_one_beat     masks that leave one drawn parity beat of every phase, with the      4, 7.4, 13.2 (L4)
                  ignored bits above 2Q drawn too, at Z = M and at a drawn smaller Z,
                  each at its smallest P (12 at Z = M); frames of L = 16, 17, 18 and
                  19 back to back in a drawn order on random tables, so that position
                  L−1 falls in every phase; all 70 positions out once at exactly
                  (W+2)·P, and DEC_ACTIVE_PM read at the end
t_pm_refusals     a set of member 2 at P = 14 applied and taken; APPLY_DEC refused     9.2, 13.2 (L4, L6)
                  with PUNCT_ALL for PM[2] = 0xFF at Z = M, for PM[2] = 0x0F at
                  Z = M/2 and for 0x0F in every phase; refused with FIT_BEATS for
                  member 4 at P = 11, for two sent parity beats a phase at
                  P = 3Q−1 = 11 and for one a phase at Z = 3M/4 and P = 8; FIT_BEATS
                  ahead of PUNCT_ALL for PM[0] = 0xFF at P = 15; after each refusal
                  STATUS, IRQ_STATUS.REFUSED, DEC_ACTIVE, DEC_ACTIVE_L and
                  DEC_ACTIVE_PM read; then a frame of the kept set, and three frames
                  of L = 17 back to back at P = 3Q with drawn masks that send at most
                  Q parity beats a phase, at exact latency
t_pm_family       the masks of member 4 and their smallest P checked against section   5.3, 13.5
                  13.5 first, then three frames of L = 24 back to back at Z = M,
                  W = 6, I = 2, P = 12 (four parity beats punctured in every phase)
                  and three at Z = 3M/4, W = 6, I = 1, P = 9 (three punctured in every
                  phase), every position at exactly (W+2)·P
t_pm_slot_drop    the slot-drop run: 64 frames of L = 64 at W = 6, I = 2 and member 4  5.3, 13.2
                  at its smallest P of 12, noisy frames from the case file of the
                  line, every position out at exactly (W+2)·P, 64·L + W + 2 slots from
                  the first start of frame to the last output position, no frame
                  dropped
t_pm_change       member 4 applied at a drawn cycle of slots 1 to 4 of a frame of      8.1, 13.1
                  member 0 at P = 16; DEC_ACTIVE_PM read right after the APPLY and
                  three cycles before the next start of frame (old masks) and eight
                  cycles after it (new masks), and the next frame must start back to
                  back; then nine frames at P = 16 and six at P = 12, below 4Q at
                  Q = 4, with Q, J and the masks (none, members 1 to 4 or drawn)
                  changed at every frame, each set applied while the frame before is
                  on the line and every frame required to start back to back
t_pm_cadence      in three rounds (member 4 at Z = M and P = 16, drawn masks at        9.1, 13.3
                  Z = M/2 and 3M/4 and P = 12): an extra beat in the last cycle of
                  position L−1 next to the following start of frame, in cycle 2Q+n_s
                  of positions L−1 and 0 and in a drawn cycle from 2Q+n_s to P−1 of a
                  drawn position; a stray beat before a start of frame; a sent parity
                  beat missing and the last beat missing; TLAST on the last sent beat
                  of position L−2, TLAST missing and the last beat moved past cycle
                  2Q+n_s−1; a tail beat before cycle 2Q; the counters checked after
                  each round
t_pm_es           ES = 1 at the smallest P of each set, L from 20 to 32: three frames  12, 13.3
                  of member 4, two saturated codewords of a member 1 to 3, and two
                  frames each of drawn masks at Z = 3M/4 and at W = W_MAX; then three
                  frames with ES = 0, 1 and 0 and new drawn masks at every frame;
                  every issue, skip and CNT_SKIP against the model
t_pm_reset        in three rounds (member 4 at Z = M and P = 12, drawn masks at        10, Interface 5
                  Z = 3M/4 and M/2): reset of 1 to 4 cycles at a drawn cycle of a
                  frame in flight, a read of CFG_PM (DEC_ACTIVE_PM in the second
                  round) set up in the first cycle after the release and a start of
                  frame of the reset set in that cycle; CFG_PM 0, the reset set in
                  DEC_ACTIVE, DEC_ACTIVE_L and DEC_ACTIVE_PM, and the frame accepted
t_pm_regs         VERSION 0x00000106; CFG_PM, DEC_ACTIVE_PM and ENC_ACTIVE_PM 0 after  Interface 3.2,
                  reset; every bit of CFG_PM, each byte strobe alone, none and three;  Codec 13.1
                  writes to DEC_ACTIVE_PM and ENC_ACTIVE_PM answered with PSLVERR and
                  ignored; masks 0xF2, 0x31, 0xA8 and 0x54 at Z = M/2, whose bits
                  above 2Q are ignored, pending until a frame takes them and then read
                  back whole in DEC_ACTIVE_PM and CFG_PM; ENC_ACTIVE_PM 0 on variant B
================= ==================================================================== ==================

The variant A tests below run on the variant A build at M = 32. They send
information frames with neither pauses nor a lead, loop the coded output
into the line input as in section 1, and read ENC_ACTIVE, ENC_ACTIVE_L,
ENC_ACTIVE_PM and ENC_PENDING at the end.

================= ==================================================================== ==================
Test              Stimulus                                                             Specification
================= ==================================================================== ==================
t_pm_codec_p3q    P = 3Q at Q = 4 and at Q = 3 (``+Q`` of its two lines), W drawn with 4, 7.4, 13.2 (L6)
                  the largest I that fits, L from 16 to 32, J and T drawn, masks of
                  member 4 or drawn masks that send at most Q parity beats a phase;
                  four frames of random and walking-one information back to back, so
                  that the hard decisions of every tail end in the last cycle of its
                  slot before the next frame's position 0; every coded frame must
                  follow the one before in the next slot, and all four looped frames
                  are compared bit by bit
t_pm_codec_change one W and P from 12 to 16 and L from 16 to 28, six sets at Q = 4, 4, 8.1, 8.3, 11.4,
                  2, 3, 1 and 4 with J = 4 and 3 in turn and the masks of member 4,    13.1
                  drawn, none, member 2, drawn and none (member 4 where masks do not
                  fit P), with SYNC_SET set; each APPLY of both sides written in the
                  middle of a frame's information once the first frame of the set
                  before has started on the coded output, ENC_ACTIVE_PM then read with
                  the old masks; two frames a set, every coded frame back to back with
                  the one before, every looped frame compared bit by bit, no frame
                  dropped for reconfiguration
================= ==================================================================== ==================

The benches treat masks in the same way on both variants. A set carries
PM[0] to PM[3], and the bench writes CFG_PM with the rest of the shadow set
only when the word changes. The line driver sends the 2Q information beats
of a position at cycles 0 to 2Q−1 and its sent parity beats back to back
from cycle 2Q in increasing beat order, a tail position only its sent parity
beats, and sets TLAST on the last sent beat of position L−1. The channel
values of punctured beats are never sent. The cadence-error count and the
latency checker use the same beat map, with the reference of a tail
position at cycle 2Q, and the latency checker gives the stream checker the
length of every variant B output position (2Q + n_s beats, n_s for a tail).
The model takes the masks with the set, so the scoreboard compares every
output beat, its cycle, TUSER and TLAST, the coded output, CNT_CORRECTED
(which leaves punctured bits out), CNT_CADENCE and every read of CFG_PM,
DEC_ACTIVE_PM and ENC_ACTIVE_PM, as it does the rest.

On variant A the coded monitor maps every coded beat to its parity beat by
the masks of the frame's set, taken at its start of frame. It fails a beat
in any other cycle, requires TLAST on the last sent beat of position L−1
and nowhere else, and requires 2Q information beats for every position that
carries information and n_s parity beats for every position. The punctured
beats come from the parity probe (``dv/tb/dmg_tb_parity_probe.sv``), which
is bound into the RTL builds of the variant A testbench and of the loopback
transmitter. It reads the encoder's wrap, active, quarter and parity
registers and pushes the full parity column of every position that the
encoder sends into the interface ``dmg_parity_if`` (``dv/tb/dmg_tb_if.sv``),
in send order. It empties the queue while the encoder is in reset. When a
coded frame ends, the monitor takes one column for each position, writes
the punctured beats into the frame and requires every sent parity bit to
equal its bit of the column. The dump then holds the full codeword and a PM
header line, and ``dmg_code.py`` checks H·c = 0 and the reference parity on
every bit, so the punctured parity is compared with the offline encoder and
not only with the RTL's own column. A punctured frame for which no column
was probed fails.

The skip plan of early stopping takes no punctured frame as clean, because
a punctured bit enters as 0 and its row blocks read unsatisfied. The issues
and skips of punctured frames are therefore compared with the model alone.

With ``+PMRANDOM=1`` every set that a test draws takes masks as well. Three
draws in ten keep every mask 0, five take a member 1 to 4 of the nested
family at the drawn Z, and two take four random bytes, drawn again until
every phase sends a parity beat at Q = 4. A Q at which a drawn mask would
leave a phase without a parity beat is left out of the solver. The solver
applies the fit rules of Codec Specification, section 2, with P ≥ 3Q and
P ≥ 2Q + n_max, and one draw in three then sets P to the smallest that fits
W, I, Z and the masks. t_codec_reset with ``+PMRANDOM=1`` always runs its
traffic before the first reset at a member 1 to 4. t_random fails a run in
which none of its sets punctures (known issue K37). The other tests do not,
so a line with few draws (t_codec_walk 208 and t_corners 245) may run
without masks, which only its log shows.

The puncturing lines of ``dv/tests.list`` are listed below with their
reasons.

======================== ============ ================================================================
Line                     Bench        Reason
======================== ============ ================================================================
t_codec_random 201       A            drawn masks and P through the encoder loop and SYNC_SET
t_codec_random 202       A            masks drawn with Z, through the 5.0 dB case
t_codec_random 203       A, M = 8     masks and Z drawn on the smallest build
t_pm_codec_p3q 204, 205  A            L6, back-to-back frames at P = 3Q, Q = 4 and Q = 3
t_pm_codec_change 206    A            masks, Z and J applied in mid-frame on both sides
t_codec_reset 207        A            resets with punctured traffic and the first cycle after each
t_codec_walk 208         A, M = 256   the lane rule with drawn masks at the shipped M
lb_punct_family 211, 212 loopback     every family member at every Q, far variants B and A
lb_punct_mix 213, 214    loopback     masks, Z and J changed back to back, far variants B and A
lb_punct_change 215      loopback     masks alone changed in mid-frame, far variant B
lb_pauses 216            loopback     drawn masks on a link with pauses, far variant B
lb_z_back_to_back 217    loopback     masks drawn with Z at every frame, far variant A
lb_tx_reset 218          loopback     transmitter reset with masks, the far decoder keeping its own
lb_sync_set 219          loopback     masks with SYNC_SET at a line delay of 200 cycles
t_pm_one_beat 231        B            L4, one parity beat a phase with L−1 in every phase
t_pm_refusals 232        B            L4 and L6, PUNCT_ALL and FIT_BEATS, then frames at P = 3Q
t_pm_family 233          B            member 4 at P = 12 and at Z = 3M/4, P = 9, exact latency
t_pm_family 234          B, M = 256   the shipped M
t_pm_slot_drop 235       B            64 noisy frames at the smallest P, no slot dropped
t_pm_change 236          B            masks applied inside a frame, masks, Z and J back to back
t_pm_cadence 237         B            cadence errors on the punctured cadence and at frame boundaries
t_pm_es 238              B            early stopping on punctured frames against the model
t_pm_reset 239           B            reset in mid-traffic with masks and the first cycle after it
t_pm_regs 240            B            register rules of CFG_PM, DEC_ACTIVE_PM and ENC_ACTIVE_PM
t_random 241             B            drawn masks and P with noise and set changes
t_random 242             B            masks drawn with Z, at 1.0 and 2.5 dB
t_random 243             B            masks drawn with Z and ES
t_m8 244                 B, M = 8     drawn masks on the smallest build
t_corners 245            B            the drawn corner sets with masks
======================== ============ ================================================================

3 Cover Points
==============

The top-level testbench samples the eighteen covergroups listed below, and
``make coverage`` requires every one of their 225 bins to be hit in the
merged data of its runs, unless an exclusion with its reason leaves the bin
out. Verilator returns 0 from ``get_coverage()``, so the figures that a run
prints at its end are not used, and the bins are read from the merged
coverage data instead (Deming-LDPC Coverage Results, section 1).

============ ==================================================================== ====
Group        Points                                                               Bins
============ ==================================================================== ====
cg_set       T, W and I values, P and L classes, table kind (shipped, random,     52
             zero and M−1 shifts, all equal), T by table kind
cg_frame     data kind (codeword, noisy, zero, saturated, random), fate           11
             (accepted, dropped for a cadence error or for reconfiguration,
             ignored), new-set bit
cg_error     every cadence error kind                                             10
cg_output    tail, UNSAT and CADENCE flags, first position, tail by UNSAT         12
cg_reset     reset while idle and under traffic                                   2
cg_code      every APPLY status code from OK (0) to FIT_BEATS (11) and the code   13
             before the first APPLY
cg_pause     information beat after a pause or at once, at a frame start and      8
             inside a frame, place by pause
cg_info      TLAST due, early or missing, late beat or none, a TLAST honoured     8
             on a late beat, new-set mark of the coded frame
cg_j         J of every frame the decoder accepts (3 and 4), T (1 to 4), J by T   14
cg_j_edge    J by frame edge of every output position: row blocks 0, 1 and 2,     20
             the last information position L−J, the first tail position L−J+1
             and the last position L−1
cg_j_change  a J change between two frames, 4 to 3 and 3 to 4, at the decoder     14
             (accepted line frames) and the encoder (coded frames), back to back
             or with a gap, change by side and change by adjacency
cg_z         Q of every frame the decoder accepts (1 to 4), P class (8, 9 to 15,  24
             16, 17 and above), Q by P class
cg_z_change  a Z change between two frames, up or down, at the decoder (accepted  14
             line frames) and the encoder (coded frames), back to back or with a
             gap, direction by side and direction by adjacency
cg_pair      an issue step of two processors with one row block, with two of      5
             different frames, or with two of one frame sharing posteriors, by
             even and odd W (from the positions on the line, sampled at R = 2)
cg_context   frames with positions between arrival and output, one to three       3
cg_wide      W of every frame the decoder accepts: 4 to 8, 9 to 15 and 16         3
cg_es_pass   pass of every skipped issue within the I of its frame: the first     4
             pass, a middle pass, the last pass, and the one pass of I = 1
cg_es        a settled bit gained, a bit lost to an unsatisfied read, to a        8
             changed flag and to a write of exactly 0, a skip refused by the
             pending term (from the model's events), a step in which processor 0
             skips while processor 1 issues and the reverse, and the first visit
             of the entering row block at W = W_MAX (from the model's issues)
============ ==================================================================== ====

Two bins of ``cg_z.q_by_p`` cannot be hit, because APPLY refuses a set
with P < 3Q (FIT_BEATS), so no frame is accepted at Q = 4 or Q = 3 with
P = 8. A frame at Q = 4 with P from 12 to 15 is accepted when its masks
send at most P − 8 parity beats in every phase, so the bin of Q = 4 at P 9
to 15 can be hit, and t_pm_family, t_pm_slot_drop and t_pm_change drive
frames there. All three bins are still left out by exclusions whose
reasons give the rule of release 1.5 (4Q > P), so that bin is not
required. The other 21 bins of ``cg_z`` must be hit.

Verilator names the bins of an array from 0 upward, whatever the first
value is. ``cg_z.cp_q.values[0]`` counts Q = 1, ``cg_code.cp_code.values[9]``
counts code 9 (Z_RANGE), and ``cg_set.cp_w.values[0]`` counts W = 4.

Puncturing adds the two groups below, which the line driver samples for
every frame that the decoder accepts. Their figures are printed at the end
of every run, but ``make coverage`` does not require their bins, because
they are not in its list of groups (``COV_GROUPS`` in
``dv/coverage/coverage.mk``).

============== ==================================================================== ====
Group          Points                                                               Bins
============== ==================================================================== ====
cg_punct       every position with at least one punctured parity beat, by its phase 6
               t mod 4 (0 to 3) and by whether it is a tail position
cg_punct_frame P below 4Q or not, and the masks of the frame against those of the   5
               accepted frame before: the same (the first frame included), changed
               after a gap, or changed back to back at the frame boundary
============== ==================================================================== ====

The masks of two frames are compared as whole CFG_PM words, so a change of
the ignored bits above 2Q alone counts as a change. Neither group samples
the encoder, so a mask change between coded frames is no cover point.
``cg_code`` has no bin for PUNCT_ALL (12), and that refusal is checked by
t_pm_refusals without being counted.

4 Encoder Cases
===============

The cases below belong to the encoder of variant A. Their rules are fixed
in the Codec Specification, section 11. R3 runs in the variant A tests named
in the table below, R5 and S3 in those tests and in the loopback bench, and
R4, S1 and S2 in the loopback bench of section 5.

======= ==================================================================== ================
Case    Test                                                                 Run by
======= ==================================================================== ================
R3      encoder to decoder round trip with walking-one and random            t_codec_walk,
        information, checked bit by bit against the lane rule                t_codec_random
R4      variant A loopback with APPLY_ENC and APPLY_DEC changing W or P,     lb_wp_change
        with the 19 empty slots and one lost frame at most
R5      random pauses of the information source between and inside           every variant A
        frames, every coded frame checked for H·c = 0 by ``dmg_code.py``     test, lb_pauses
S1      encoder marks the first frame of a new set, far decoder with         lb_sync_set
        SYNC_SET and a line delay longer than one frame
S2      encoder reset under traffic with L+19 empty slots before its         lb_tx_reset
        first frame, far decoder loses no frame after it
S3      a late information beat discarded, later beats in their own          t_codec_tlast,
        places, TLAST honoured on a discarded beat                           lb_info_errors
======= ==================================================================== ================

5 Loopback Bench
================

5.1 Structure
-------------

The loopback bench (``dv/loopback/loopback.f``, top ``dmg_lb_top``) sends
information into the variant A RTL (``dmg_codec_top``) as transmitter,
carries its coded output over a line model and decodes it in a far decoder.
Both far tops are built. The plusarg ``+FAR=A`` selects a second
``dmg_codec_top`` and ``+FAR=B`` (the default) selects ``dmg_rx_top``, and
the other top is held in reset with an idle line, so one build serves every
loopback line. Both sides run on one clock, and each has its own reset and
its own APB driver. A line of ``dv/tests.list`` with the word ``loopback``
runs this bench.

The line model maps each coded bit to a 6-bit channel value whose sign is
flipped where the bit is 1. The magnitude is a constant drawn per frame
from 4 to 31, or with ``+CASES`` the next value of a channel case file.
TVALID, TUSER and TLAST travel with their beats, and the line delays every
beat by the same number of cycles (``+DELAY``, drawn from 20 to 300 without
it).

The information source pauses before any beat, and backpressure comes from
``s_info_tready`` alone. By default the pauses inside one position add up to
at most P−5 cycles, so that no beat reaches the encoder late. The source can
also pause for P to 3P cycles before a beat after position 0, and end a
frame with TLAST on time, early or missing (followed by one to six excess
beats, the last with TLAST). lb_info_errors sets these itself, and
``+INFO_ERRORS=1`` adds them to any other test, with a long pause before
3 % of the beats and half of the frames ending early or without TLAST.
Gaps between frames are set by each test.

The information that the encoder must code follows from the accept cycle of
every beat. Position p of a frame whose start of frame leaves the encoder in
cycle s is cut off in cycle s + p·P − 2 (Codec Specification, section
11.2). A beat accepted in that cycle or earlier is coded, and every other
beat is coded as zero. It counts as late unless an early TLAST was accepted
by the cutoff of its position (section 11.6 and 11.7).

5.2 Checks
----------

The checks below run on every loopback test.

=============================================== ===========================================================
Check                                           Expected from
=============================================== ===========================================================
slot in which every coded frame starts, and a   the first slot that section 11.4 allows, from the cycle in
frame that has not started once that slot has   which position 0 was complete, the previous frame's last
passed                                          slot, the empty slots after reset and the W or P rule
cadence, TUSER and TLAST of every coded beat,   section 11.5, with the set each frame takes from the
and zero TDATA, TUSER and TLAST while TVALID    APPLY_ENC cycles of section 11.4
is low
every coded frame                               the model's offline encoder run on the information that
                                                the encoder must code, then H·c = 0 in the bench and in
                                                ``dmg_code.py``
transmitter ``s_info_tready``, every coded      a variant A reference model fed the transmitter's inputs
beat, every decoder output beat, ``irq`` and
every APB read
every far output beat, its cycle, TUSER,        a far reference model of the same variant fed the same
TLAST, ``irq`` and every far APB read, and for  line beats
``+FAR=A`` ``s_info_tready`` and the coded
output
set of every frame the far decoder accepts      the set the frame was coded with
every position of every coded frame at the far  due (W+2)·P cycles after its first beat reached the far
output                                          line, and a missing beat is a lost frame
hard decisions of positions 0 to L−J, beat by   the information coded, on frames not cut off by a reset
beat                                            whose channel values so far have no wrong sign, which
                                                must also show UNSAT and CADENCE clear
hard decisions of positions 0 to L−J of every   the information coded, when no position of the frame
whole frame at the far output                   carried UNSAT (frames through a noise case included)
UNSAT of every position of a whole frame at a   the syndrome of row block t at the frame's J (Codec
far decoder of variant B                        Specification, section 7.2) over the decisions seen at the
                                                far output, recomputed by the bench
count of whole frames compared bit for bit      at least one, and with ``+CASES`` at least ``+COMPARED``
                                                frames sent through the noise case (1 without it)
far CNT_RECON_DROP, and CNT_CADENCE where no    zero at the end of the test
reset cut a frame
``s_info_tready`` for a first beat while        low, from the cycle after the CTRL write (section 11.8)
ENC_EN is 0
``s_info_tready`` in the first cycle after a    high, and the beat waiting there accepted
transmitter reset
``s_info_tready`` and coded TVALID in reset     low
=============================================== ===========================================================

lb_info_errors, lb_enc_enable and lb_tx_reset also read CNT_ENC_LATE,
CNT_ENC_LAST and IRQ_STATUS.ENC_ERR of the transmitter at the end and
compare them with the late beats and TLAST errors that the bench counted
since the last transmitter reset.

Three faults planted at the transmitter's ports in a copy of the bench were
each caught, once with the transmitter's model comparison and once without
it. One coded bit flipped (lb_pauses) was caught by the model, and without
it by the offline encoder and the H check. ENC_EN kept set at the APB port
of the RTL (lb_enc_enable) was caught by the model and by the ENC_EN check
of the source. TLAST held low at the information port (lb_info_errors) was
caught by the model, and without it by the start-slot check, which before
this probe caught a frame that never started only through the watchdog.
Two faults planted in a copy of the far check were each caught on
lb_pauses with the 5.0 dB case: one parity decision flipped before the
syndrome check, and one information bit flipped in the expected column of
a frame without UNSAT. The second fault, planted in the hard-decision
monitor of the variant A testbench, was caught on t_codec_random (seed 38).

Positions of frames that reached the far decoder before or during its own
reset are lost without output (Codec Specification, section 10) and are not
expected. A frame cut off by a transmitter reset is expected at the far
output, but its data and flags are not compared. A cycle watchdog ends a
test that runs past its budget.

5.3 Tests
---------

Each test below has its own lines in ``dv/tests.list``, at M = 32 with both
far variants, and lb_wp_change and lb_tx_reset once more with
``+INFO_ERRORS=1``. lb_pauses, lb_sync_set, lb_wp_change and lb_info_errors
run at M = 256 as well, and lb_sync_set and lb_info_errors at M = 8.

=============== ================================================================ ==========================
Test            Stimulus                                                         Covers
=============== ================================================================ ==========================
lb_wp_change    reset set, then two changes of W or P on a gap-free link:        R4, Specification 8.3,
                APPLY_ENC in mid-traffic, and APPLY_DEC of the same set once     11.4
                the last frame of the old set has reached the far line
lb_pauses       one random set at both ends, gaps between frames from none to    R5, Specification 11.2
                (L+W+4)·P cycles, pauses inside frames, constant magnitudes      to 11.4, 7.2
                and the 5.0 dB case
lb_sync_set     SYNC_SET = 1 at the far decoder, APPLY_DEC and then APPLY_ENC    S1, Specification 8.2,
                a quarter into a coded frame, once keeping W and P and once      8.3
                changing them, line delays of 200 and 1,500 cycles (every frame
                of the test is shorter than 1,500 cycles)
lb_tx_reset     reset set, a transmitter reset of 1 to 6 cycles while the far    S2, Specification 10,
                decoder is in the middle of a frame, traffic after it            11.8
lb_resets       far decoder reset alone with a line start of frame and an APB    Specification 10,
                read set up in its first cycle after reset, then a transmitter   Interface 5
                reset alone in mid-frame with an APB read set up and an
                information beat in its first cycle after reset, and on each
                side a shadow write two cycles before the release that must
                have no effect
lb_info_errors  one random set, pauses of P to 3P cycles before 5 % of the       S3, Specification 11.6,
                beats after position 0, TLAST on time, early (on beat 0 of the   11.7
                frame in a quarter of those frames) and missing in turn, and
                at least one late beat, early and missing TLAST in every run
lb_enc_enable   one random set, ENC_EN cleared in the middle of a coded frame    Specification 11.8,
                for one to two frame lengths, later by two CTRL writes 0 to 4    Interface 4.7
                cycles apart, and then by a write that completes in the cycle
                of an idle input's first beat (the beat is accepted) or one
                cycle before it (the beat waits)
=============== ================================================================ ==========================

The lb_sync_set lines with ``+CUT=1`` test the claim of a pending set by a
dropped marked frame (Codec Specification, section 8.3). Empty slots are cut
from the line before the first frame of the change of W or P, and the
frames of the old sets travel that many cycles longer instead. The marked
first frame of the new set then reaches the far decoder in slot L+k of the
grid of the frame before it, with k drawn from 0 to W+1, after that frame's
last position and before the decoder is idle. It must be dropped, and so
must every later start of frame that arrives before the decoder is idle.
The test sends enough frames of the new set that at least two arrive after
that. The first of them is unmarked and must take the set and realign the
grid. The bench predicts the drops from the far line cycles apart from the
model. It expects no output from a dropped frame and expects every other
frame's output (W+2)·P cycles after its first beat with the set it must
take. Every far output beat and its cycle are compared with the far model.
At the end CNT_RECON_DROP must equal the drops predicted, DEC_ACTIVE must
show the new set and STATUS must show no set pending and DEC_WAIT clear. The
lines run at M = 32 with both far variants and line delays of 200 and 1,500
cycles, and at M = 8. Release 1.6 decodes the unmarked frame with the old
set, so these lines fail on it at that frame's first output beat.

The cut replay of the recorded one-processor stream (``lb-r2-replay-cut``)
tests the same rule at W = 16. It moves every frame after the cut, not only
the first frame of the new P, and the next frame of the new set, unmarked and
at idle, must take the set.

The variant B test t_sync_claim tests the claim with a line that the bench
drives itself, so each start of frame is marked or unmarked as the case
needs (Codec Specification, section 8.3). Every case starts from a home set
of W = W_MAX (16), I = 2, P = 20 and L = 16, taken at idle by a marked
frame, with the counters and IRQ_STATUS cleared. Each pending set has another
W or P and L = 16, so a frame dropped at the change ends two slots before the
decoder is idle and the next start of frame arrives in the wait. The four
cases of one run are listed below.

==== ================================================================ =================================
Case Stimulus                                                         Required of the decoder
==== ================================================================ =================================
1    SYNC_SET = 1, a W change applied inside a frame, a marked frame  the unmarked frame takes the set
     dropped at the change, an unmarked frame dropped in the wait,    and runs at the new latency
     then an unmarked frame after idle
2    SYNC_SET = 0, a W change, an unmarked frame dropped at the       the marked drop in the wait
     change, SYNC_SET set in the wait, a marked frame dropped in the  claims the set, and the unmarked
     wait, then an unmarked frame after idle                          frame after idle takes it
3    as case 2, but the frame dropped at the change is marked and no  the unmarked frame keeps the old
     frame arrives in the wait, an unmarked frame in the idle cycle,  set with the new one pending, and
     then a marked frame after idle                                   the marked frame takes it
4    SYNC_SET = 1, a W change, a marked frame dropped at the change,  the unmarked frame takes the
     APPLY_DEC of a set with another W and P in the wait, then an     second set
     unmarked frame after idle
==== ================================================================ =================================

STATUS, CNT_RECON_DROP, DEC_ACTIVE, DEC_ACTIVE_L and IRQ_STATUS are read one
slot after each drop and each accepted start of frame and once the decoder is
quiet, and STATUS also in the idle cycle and three cycles after it. These
reads carry no expectation of their own, because the scoreboard compares
every access with the model, as it does every output beat, its cycle, TUSER,
TLAST and ``irq``. IRQ_ENABLE holds RECON_DROP and DEC_TAKE, and RECON_DROP
is cleared after the last drop of a case, so ``irq`` rises in the cycle of
the take. The bench checks that each drop and the APPLY_DEC of case 4 fall
before the decoder is idle. The test runs at M = 32 (seed 254) and M = 8
(seed 255).

Each case fails against a copy of the model with one rule of the claim
changed. The copies were run once each at M = 32 on seed 254 and are not
kept. The first check that fired in every failing case was ``irq``, two
cycles after the start of frame at idle, followed by the STATUS,
DEC_ACTIVE and IRQ_STATUS reads one slot later and the first output beat of
that frame. CNT_RECON_DROP fired in none of them, because the drops are the
same.

=============================================================== ===============
Rule changed in the model copy                                  Cases failed
=============================================================== ===============
no claim, only a marked start of frame takes the set            1, 2 and 4
a start of frame dropped in the wait claims nothing             2
a marked drop claims the set with SYNC_SET = 0 as well          3
an APPLY_DEC ends the claim                                     4
=============================================================== ===============

5.4 Limits
----------

The transmitter and the far decoder are each compared with their own
reference model in every loopback line. A far decoder of variant A receives
no information, so its encoder ports are checked only while idle. It shows
no parity decisions either, so its UNSAT flags are checked against the far
model alone and not against a syndrome recomputed by the bench. A frame
through a noise case that carries UNSAT is compared with the far model
only, and a frame whose decisions satisfy every check but differ from the
information sent fails. Frames cut off by a transmitter reset or shortened
by a far reset are not compared with the information. Walking-one
information (case R3) is not driven here, and the transmitter's own line
input stays idle.

5.5 Both Protographs
--------------------

Every loopback test draws J from 3 and 4 with the rest of each random set,
for APPLY_ENC and APPLY_DEC alike, so the lines of section 5.3 run frames
of both protographs. The bench takes the tail positions, the information
positions 0 to L−J, the cadence of the coded and far output and the due
beat of TLAST from the J of each frame's set. It writes CFG_J with the
other shadow fields. The syndrome of the UNSAT check and the codeword check
of every coded frame are computed by the bench from the Codec
Specification, section 3, apart from the model. The monitor checks that
every coded dump holds the header line of its J, which ``dmg_code.py``
reads for its H check.

The plusargs ``+J`` and ``+L`` hold every drawn set of a test to that J and
L, and ``+J_CHANGE=1`` makes both set changes of lb_sync_set change J. A
set that a test holds or changes to J = 3 takes the recommended (3,6) table
of the Codec Specification, section 3.1, at the M of the build, while a set
that draws J = 3 at random keeps its random table. In lb_tx_reset,
``+J=3`` applies the W, I, P and L of the reset set with J = 3 on both
sides, and after the transmitter reset the bench holds its source until
the set is restored with APPLY_ENC (Codec Specification, section 8.4). The
lines of ``dv/tests.list`` for J are listed below, all at M = 32 unless
stated.

=============== ================================================================ ==========================
Test            Stimulus                                                         Covers
=============== ================================================================ ==========================
lb_j_change     J = 4, 3 and 4 on one grid, then J = 3 with another W or P,      Specification 3, 8.1,
                then J = 4 on that grid, two frames or more each, gap-free,      8.3, 11.4
                APPLY_ENC in mid-traffic and APPLY_DEC of the same set once
                the last frame of the old set has reached the far line. A
                change of J alone must start the new set in the slot after
                the old set's last position, and no frame may be dropped.
                Both far variants, and once each at M = 256 and M = 8.
lb_pauses       ``+J=3`` at L = 16, at L = 512 with far variant A, and through   Specification 3, 4, 7.2,
                the 2.5 dB case, so that set UNSAT flags are also checked        11.3
                against the syndrome at J = 3
lb_info_errors  ``+J=3`` at L = 16 with both far variants and at L = 512, with   Specification 11.6, 11.7
                early and missing TLAST around beat 3 of position L−J
lb_sync_set     ``+J_CHANGE=1`` at line delays of 1,500 and 200 cycles, the      Specification 8.2, 8.3
                second with far variant A
lb_tx_reset     ``+J=3``, transmitter reset while the far decoder is inside a    Specification 8.4, 10
                (3,6) frame, both far variants
=============== ================================================================ ==========================

5.6 Circulant Sizes
-------------------

Every loopback test draws Z with the rest of each random set, and the
plusarg ``+Q`` holds every drawn set of a test to Q = 4Z/M. The bench takes
the beats of a position, the tail cycles, the due beat of both TLASTs and
the encoder cutoff (cycle P−2 of slot s−2) from the set of each frame. Its
own H check and its comparison with the information sent work at the Z of
each frame. The lines for Z are listed below, at M = 32 unless named.

=================== ============================================================ ==========================
Test                Stimulus                                                     Specification
=================== ============================================================ ==========================
lb_z_sweep          each Z at P = 16 and at its smallest fitting P, in random    2, 4, 11.2
                    order (M = 32 and 8, one line through a noise case at J = 3)
lb_z_back_to_back   one W and P, a new Z at every frame, each frame in the slot  8.1, 11.4
                    after the last one ended (M = 32 and 256)
lb_cutoff           random pauses, with the last beat of some positions one      11.2, 11.6
                    cycle before, at or one cycle after its cutoff
lb_pauses,          the tests of section 5.3 held to Q = 1, 2 or 3               as in 5.3
lb_info_errors,
lb_tx_reset
=================== ============================================================ ==========================

5.7 Early Stopping
------------------

With ``+ESRANDOM=1`` every loopback draw takes ES as well, apart from the
set of each run that section 2 holds to ES = 1, and the bench writes CFG_ES
on a side only when its value changes, so the lines without it make the
accesses of release 1.3. The far decoder's CNT_SKIP is read at the end and
compared with the far model. The encoder carries ES with its set and does
not use it, so the coded frames and ENC_ACTIVE are checked as before.

5.8 Puncturing
--------------

With ``+PMRANDOM=1`` three loopback draws in four take masks. Each mask is
a random byte, and half of them take a second random byte on top so that
fewer beats are sent, drawn again until every phase sends a parity beat.
One draw in three then sets P to the smallest that fits W, I, Z and the
masks. The bench writes CFG_PM on a side only when its value changes, so
the lines without the plusarg make the register accesses of release 1.5.

The monitor expects every coded beat in the cycle that the masks of its
frame give, with TLAST on the last sent beat of position L−1 and TVALID low
in every other cycle. Before its comparison with the offline encoder and
the H checks of the bench and ``dmg_code.py``, it fills the punctured beats
of every coded frame from the parity probe of the transmitter and requires
every sent parity bit to equal the probed column, as in section 2. The far
check expects 2Q information beats and n_s parity beats for every position
at a far decoder of variant B (n_s beats for a tail position), and Q beats
at variant A as before. It places every soft-output parity beat by the
masks and compares the information decisions of every position of a frame
on a clean line with the information sent.

For a punctured frame at a far decoder of variant B, the bench neither
recomputes UNSAT from the syndrome nor requires UNSAT clear on a clean
line. The far output shows no decision of a punctured bit, and a punctured
bit that the window cannot resolve leaves its checks unsatisfied on a clean
line too. The far model's comparison of TUSER stands for both checks, and
the bench prints how many frames it left out of the syndrome check.

lb_tx_reset with ``+PMRANDOM=1`` draws masks for its set. After the
transmitter reset it reads CFG_PM and ENC_ACTIVE_PM of the transmitter as 0
and DEC_ACTIVE_PM of the far decoder as the masks that it kept. The
puncturing tests of the loopback bench are listed below, at M = 32.

=============== ================================================================ ==========================
Test            Stimulus                                                         Specification
=============== ================================================================ ==========================
lb_punct_family members 0 to 4 of the nested family at each Q = 1 to 4, twenty   13.2, 13.5
                sets in a random order, each at the smallest P of section 13.5
                (8 at Q = 1 and 2) with W drawn and the largest I that fits, one
                frame each; every coded frame whole and dumped, and the
                information of every position of every frame compared at the far
                output; both far variants
lb_punct_mix    one W and P from 12 to 16, eight sets with another Q at every    8.1, 11.4, 13.1
                change, J drawn, and masks none, drawn or a member 1 to 4 in
                turn (member 4 where the masks do not fit P); masks must be set
                and cleared at least once each, every change must start in the
                slot after the old set's last position, and every frame is
                checked as in lb_punct_family; both far variants
lb_punct_change one set without masks, then four changes of the masks alone      8.1, 13.1
                (drawn, none, drawn, none), two frames a set; APPLY_ENC written
                while the last frame of the old set takes its information and
                APPLY_DEC once that frame has reached the far line; every change
                back to back and every frame checked as in lb_punct_family
=============== ================================================================ ==========================

No loopback line resets the far decoder alone with masks set, because
lb_resets draws none. t_pm_reset resets the decoder of variant B with
masks set.

6 Gate-Level Tests
==================

6.1 Runs
--------

``make gls`` runs the top-level testbench and the reference model on the
synthesized netlists of both tops, outside CI. Each line of
``dv/gls/tests.list`` names a test, a seed and M, and the word ``codec``
selects variant A. The netlist is the one that ``make synth`` writes at
that M, and it is synthesized again when it is missing or older than the
RTL, the constraints or the synthesis script. The cells run on the
behavioural models of the IHP SG13G2 standard cell library with their
timing left out, so the runs have zero delay. The simulator runs in four
states with no random start values, so every flop without a reset starts
at X.

The runs are listed below, all at M = 32.

================ ======= ====================================================================
Test             Top     Purpose
================ ======= ====================================================================
t1_smoke         B       two frames of the reset set with T = 1, from the X start
t_reset          B       resets in mid-traffic, and accesses and a start of frame in the
                         first cycle after them
t_regs           B       every register and access rule
t1_smoke         A       the same, with the encoder busy on random frames
t_codec_reset    A       resets with the encoder, its buffer and the decoder busy
t_regs           A       every register and access rule on variant A
t_z_back_to_back B       frames of every Z back to back, Z going up and down, at P = 16
                         and P = 12
t_target         B       W = 16, I = 2, two frames at the widest window
t_es_clean       B, A    early stopping on clean codewords, with CNT_SKIP and every output
                         against the model; the issue counts of the row processors, which
                         need the RTL probe, are not compared on a netlist
t_pm_family      B       the puncturing family at P = 12 (Z = M) and P = 9 (Z = 3M/4), back
                         to back, with every soft beat against the model
================ ======= ====================================================================

A punctured frame of the variant A testbench takes its punctured parity for
the H check from the parity probe, which reads a register of the RTL
encoder, so no punctured run of variant A is in the list (known issue
K34).

6.2 Checks
----------

Every run compares each output beat, ``irq``, ``s_info_tready``, the coded
output and every APB read with the model in every cycle, as the RTL runs do,
and a variant A run H-checks every coded frame. The comparison is four-state,
so an X on a compared output fails the run.

A known-output checker (``dv/gls``) is bound into the testbench top and
samples the control outputs at every falling clock edge. While ``rst_n`` is
low it expects the values that the Deming-LDPC Interface, section 5, gives
in reset: every TVALID low, ``s_info_tready`` low, ``irq`` low, PREADY high
and, in an access phase, PSLVERR low. From the first cycle after the
release, the one that begins at the clock edge where ``rst_n`` rises, every
TVALID and TLAST, ``s_info_tready``, PREADY, PSLVERR and ``irq`` must be 0
or 1 in every cycle. The checker also counts the control outputs that are
unknown before the first reset, and a run in which none is unknown fails,
because it did not start from X. The last step of t_reset makes an access
phase in reset.

6.3 Limits
----------

The following are not checked at gate level:

- The assertions inside the RTL modules, which the netlist does not hold.
  The testbench reads the design only at its ports, apart from the issue
  probe and the parity probe of the RTL builds (section 2), which the
  netlist runs do not bind. Their file lists define ``DMG_TB_GATES``,
  with which the early-stopping tests log that the issue counts are not
  compared and compare the rest. A punctured coded frame would fail there
  for want of its punctured beats, and no gate-level run sets a mask.
- Timing. Setup, hold and delays are the layout's checks.
- The routed netlist, the loopback bench and the builds at M = 8 and 256.
- TLAST in reset, which the Interface does not define, and the TDATA and
  TUSER of the decoder output while TVALID is low.

7 Mutants
=========

7.1 Method
----------

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate test bugs:
one-line faults of the RTL, each with its old text, its new text and the
test that must catch it. ``dv/mutants/dmg_mutants.py draw`` picks the lines
with ``shuf`` from a fixed seed, half in control units and half in data
units, and changes each line with the first operator of a fixed list that
applies. ``make mutants`` applies every row to its own copy of the
repository, never to the product, and runs the row's test there at M = 32.
A row is killed when its test fails, including by a design assertion or by
the cycle watchdog. A build error or a wall-clock time-out is no kill. A
row that survives must be proved equivalent by a proof in
``formal/mutants`` (listed in ``dv/mutants/equivalent.tsv`` and rerun by
``make mutants``) or waived with a reason in ``dv/mutants/waivers.tsv``,
where at most two waivers are allowed. The table is committed before a run,
and a row leaves it only when it does not build or its line is gone.

A mutant run ends at its first error or failed assertion, which kills the
row as the rest of the run would, so a killed row of the delta write-back
(row 84) took 0.4 s where the whole run took 6.0 s. Each copy builds the
simulation of its own, because the simulator reuses a cached build only
when every source is unchanged. A second row of the same file run with the
cache that the unchanged sources and the first row had filled took 10.4 s,
and 10.2 s without a cache. The same row run again on that cache took
1.9 s, and the base run that followed on it was built again (8.6 s), so a
shared cache would also cost the regression its builds.

7.2 Release 1.2
---------------

Before the run, every row was moved to the line that holds its text on
release 1.2 by way of the difference from release 1.1, so that a text that
occurs twice is not matched to the wrong line. Rows 10 and 52 keep their
statement, whose alignment changed, and their old and new text were
realigned. Three rows left the table because their lines are gone: row 24
(the barrel shifter's instance in the row processor, which the QSN networks
replace), row 31 (the slotter's expected-beat rule, rewritten for Q) and
row 40 (the encoder's issue condition, rewritten).

The draw from the lines release 1.2 added or changed
(``draw --changed a80602d``) gave 16 rows from the pooled lines (rows 55
to 70), and one more row each (rows 71 to 75) from the slotter, the
sequencer, the code table, the QSN shifter and the row processor, which the
pooled draw had missed. The delta
write-back, the LLR store and the message store have no drawable changed
line, because their changes are in assertions only. The units' usual tests
run at Z = M, so the new rows run against tests that draw Z below M. The
following table gives the test of each unit's new rows.

============================== ====================== =====================================================
Unit                           Test of the new rows   Reason
============================== ====================== =====================================================
slotter, exit syndrome         ``t_z_tails``          every Q, both protographs, tail beats missing or early
sequencer, exit                ``t_z_back_to_back``   Z steps up and down between frames on one grid
code table                     ``t_z_shifts``         shifts 0 and Z - 1 at every Z
register file                  ``t_z_codes``          APPLY status codes of Z, the shifts and the beat rule
encoder input                  ``t_z_codec_tlast``    late beats and TLAST errors at Z below M
encoder                        unit ``encoder``       sets of every Q against its own reference
QSN network and shifter        unit ``qsn_shifter``   unchanged mapping, the unit draws the quarter
row processor and check unit   unit ``row_processor`` unchanged mapping, the unit draws the quarter
============================== ====================== =====================================================

Every test used by a row was run on the unmutated design through the same
target, and all 16 passed, ``t_z_codec_stall`` at M = 8 as well.

7.3 Release 1.3
---------------

Every row was moved to the line that holds its text on release 1.3 (14 rows
moved, among them the rows of the files that were formatted). Three rows
left the table because their lines are gone: row 23 (the message store's
write hit, now one for each write port), row 28 (the write-back's write
enable, now planned at the issue) and row 46 (the sequencer's entry of a
continuing slot, now taken from the window index of each processor).

The draw from the lines release 1.3 added or changed
(``draw --count 16 --changed f04ac29``) gave rows 76 to 91, eight in
control units (sequencer, code table, slotter) and eight in data units
(delta write-back, LLR store, message store). Before that draw the script
was changed to leave out the conditions of generate blocks at module
level, which are elaboration checks and no logic. The rows run against
the units' usual tests, which run at the package default R = 2, so every
issue of them is a pair. All 16 tests pass on the unmutated design. Rows
76 to 87 and 89 to 91 are killed by their tests. Row 88 survives and is
proved equivalent (``formal/mutants/README.rst``): it casts the posterior
of the pair sum to its own 8 bits, and the sign extension gives the same
sum.

7.4 Release 1.4
---------------

Early stopping moved 39 rows to new lines, found through the changes of the
units since release 1.3 rather than by their text, and none left the table.
Every row of release 1.3 was run again on the units of release 1.4 and kept
its outcome. The draw from the lines that early stopping added or changed
(``draw --count 10 --changed e719ab4 --seed 2026``) gave rows 92 to 101, five
in control units (register file, sequencer, code table) and five in data
units (row processor, delta write-back), each run against the unit
testbench of its unit. Row 93 (the reset value of the sequencer's pass
dirty flag) first survived, because no issue is requested in the slot that
it changes. A miter did not close in 25 minutes, and the control unit
testbench now checks the sequencer's skip state in every clock, idle slots
included, which kills it. Row 100 is killed only by a design assertion of
the write-back.

7.5 Release 1.5
---------------

Settled row blocks moved 22 rows to new lines. Where the text occurs at
several lines, the row went to the line whose logic is the same as at its
line on release 1.4: rows 22 and 88 to the pair saturation (lines 61 and
60), row 85 to the single saturation (line 43), row 33 to the reset of the
exit bank select (line 337) and row 98 to the reset of the visit delay line
(line 215), which replaces the step delay line of its old line. The proofs
of rows 72 and 88 find the mutated line by its number, which is now 53 and
60 in ``formal/mutants/mutant_72.sby`` and ``mutant_88.sby``, and the miter
of row 72 compares the sequencer's settle request output in place of the
removed skip output. Six rows left the table, each because its line is gone
in release 1.5, as the following table lists.

=== ============================= ==============================================
Row Unit                          Line
=== ============================= ==============================================
93  sequencer                     reset of the pass dirty flag
94  sequencer                     skip flag set
96  sequencer                     pass dirty flag cleared
99  delta write-back              changed flag of a lane
100 delta write-back              reset of the step delay line
101 delta write-back              dirty output
=== ============================= ==============================================

The script now lists the settle unit (control, unit ``control``) and keeps
the highest id drawn in the table, so the id of a row that left is not
given again. The draw from the lines release 1.5 added or changed
(``draw --count 10 --changed e93249e --seed 2026`` with the sequencer and
the code table run against unit ``control``) gave rows 102 to 111. The five
control rows fell in the settle unit and the five data rows in the delta
write-back. The register file and the row processor have no drawable
changed line, because their changes are in constants and declarations.
The following table gives the new rows and what kills each.

========== =============================== =============================================
Rows       Unit and test                   Killed by
========== =============================== =============================================
102        settle, unit ``control``        the bench's skip check
103        settle, unit ``control``        the bench's settled bit check
104        settle, unit ``control``        the settle unit's settled bit range assertion
105        settle, unit ``control``        the bench's settled bit check
106        settle, unit ``control``        the settle unit's flags assertion
107        write-back, ``delta_writeback`` the write-back's zero test assertion
108 to 111 write-back, ``delta_writeback`` the bench's write enable and flag checks
========== =============================== =============================================

The moved rows and the new rows, 32 in all, were run through
``make mutants`` targets on release 1.5. Every moved row kept its outcome:
row 88 survives and its proof passes (17 s), and rows 1, 17, 18, 21, 22,
32, 33, 75, 77 to 79, 81, 83 to 85, 89 to 91, 97 and 98 are killed, each
by a bench check or a design assertion. Row 72 is proved equivalent by its
proof (45 s). In that run its test ``t_z_back_to_back`` failed without a
mutant, on intermediate sources of the testbench, and it passes on the
sources of the release. All 90 rows and their proofs were then run by
``make mutants`` in two runs of ``.ci/run`` on clean clones of release 1.5
(commits ``cc5d835`` and ``dc9e18e``), with the outcome of section 7.6. The
ten new rows were run once before the table that holds them was committed,
and were committed unchanged.

7.6 Results
-----------

The outcome of the rows on release 1.5 is given in the following table,
from the runs of each row described above. On release 1.4 the table held
86 rows (77 killed, 7 proved equivalent and 2 waived), and on release 1.3
76 rows (67 killed, 7 proved equivalent and 2 waived).

============================ ======= ======= =====
Outcome                      Control Data    Total
============================ ======= ======= =====
rows                         47      43      90
killed by their test         42      39      81
proved equivalent            3       4       7
waived                       2       0       2
survived, no build, time-out 0       0       0
============================ ======= ======= =====

On release 1.2 the table held 63 rows (55 killed, 6 proved equivalent and
2 waived), and its results are described below.

In the first run, six rows survived with neither a proof nor a waiver. Row 36 in the encoder input survived
``t_codec_random``, whose first line (seed 39) runs at Z = M and which killed
it on release 1.1. Why its late beats no longer reach the row was not
analysed. Row 55 survived ``t_z_codec_tlast``, whose late beats never leave
the input a whole position behind a cutoff. Both rows now run against the
new directed test ``t_z_codec_stall`` (``dv/tb/dmg_tb_tests_mutants_z.svh``,
two lines in ``dv/tests.list`` at M = 32 and 8), which kills both. It stalls
the information input of a running frame at every Q, once for one slot past
the beats held ahead and once for three, and requires the model to count at
least 2Q late beats for the longer stall. CNT_ENC_LATE and the coded frames
are compared with the model as in the other variant A tests. Rows 57, 67,
69 and 72 are proved equivalent (``formal/mutants/README.rst``). The waivers
of rows 4 and 6 are unchanged.

Many kills of the new rows come from design assertions rather than from the
bench's own checks: rows 55, 59, 60, 61, 66, 71, 73, 74 and 75. Rows 36, 56,
58 and 62 fail on a check of the bench. A netlist, which holds no
assertions, would catch the first group only where the bench also sees the
difference, and that was not measured.

8 Regression Run Time
=====================

8.1 Where the Time Goes
-----------------------

The figures below come from one ``make test -j4`` on release 1.6 with the
changes of section 8.3 not yet made, on the eight-core machine while other
work kept its load between 13 and 24. The wall time of each job is its
``.time`` file, which the load stretches about two and a half times, so
the simulations are also given by processor time, sampled every 2 s from
the simulator's own process. Three jobs were held while the probes of
section 8.2 ran, which adds to their wall time only. The run took 4,498 s
and 256 jobs of 17,933 job seconds, and make with all that it started used
7,066 s of processor time. lb_j_change s62 at M = 256 reached the time
limit of 1,800 s after it had been held for 457 s, and the H check of
lb_pauses s41 and lb_sync_set s38 at M = 256 failed because galois was
not yet installed for the Python that ran it. Every other run passed.

The time of the jobs is divided as follows.

======================== ==== ============ ============== ============================================
Jobs                     Runs Wall time, s Processor, s   Largest
======================== ==== ============ ============== ============================================
list runs at M = 256     23   11,294       2,966          lb_pauses s41 607 s, lb_j_change s62 488 s,
                                                          lb_sync_set s38 484 s, t_target s28 380 s
list runs at M = 32, 8   205  5,830        2,876          lb_pauses s65 112 s, lb_info_errors s67 80 s,
                                                          lb_sync_set s48 66 s
Python self-tests        4    595          not sampled    dmg_girth 476 s, dmg_ber 106 s wall
model cross-checks       2    111          not sampled    xcheck at M = 256 78 s wall
unit runs                18   85           not sampled    events at M = 32 21 s wall
formal and model runs    4    18           not sampled    formal-sim-m8 7 s wall
======================== ==== ============ ============== ============================================

The processor time of t_target s5 at M = 256 was not sampled. The 23 runs
at M = 256 take as much processor time as the 205 others, and their time
grows with their frames. t_target sends 64 frames of L = 64, and a
loopback run simulates a variant A codec and a far decoder. Only three
runs at M = 32 took over a minute of processor time. How the time of a run
divides between the RTL, the model and the scoreboard was not measured,
because the testbench has no plusarg that turns the model or the logging
off and no copy of it with one was built.

Logs and dumps cost nothing measurable. The 256 logs hold 897 kB
together, with one line a frame and no line a beat, and the largest is
12 kB. The 925 coded-frame dumps hold 4.3 MB, and every one is read by the
H check. The H check is one call of ``dv/scripts/dmg_code.py`` for all
dumps of a run. On the 14 dumps of lb_sync_set at M = 256 it took 2.5 s
of processor time, 1.7 s of which is the import of galois. About 124
runs write dumps, so the imports cost about 210 s of processor time in a
regression.

8.2 Simulator Builds
--------------------

The simulator keys a kept build by file list, top, defines and options,
and writes the build into its cache when the first run of that build ends.
Runs of one build that start before then each compile it. ``make test``
of release 1.6 has the 39 builds listed below, and 38 once the stream
replays share a build (section 8.3).

================================== ====== ============================================
Build                              Number Runs
================================== ====== ============================================
list runs, variant B               5      M = 32, 256 and 8, R = 1 at M = 32, and the
                                          random-init run
list runs, variant A               5      M = 32, 256 and 8, R = 1 at M = 32 and 8
list runs, loopback                3      M = 32, 256 and 8
unit testbenches                   18     nine units at M = 32 and 8
model self-test, cross-checks      3      model at M = 32, xcheck at M = 32 and 256
formal testbenches                 3      decoder at R = 2 and R = 1, encoder
loopback stream                    2      recording at R = 1, replays with DMG_R=2
================================== ====== ============================================

A build was timed as the processor time of a run on an empty cache less
that of the same run on a full one. The run on an empty cache was the
command of ``make test`` for that run, given by hand with a cache folder
of its own. The run on a full cache was the job of section 8.1, and for
the unit a second run on the same cache.

================================== ============ ============ ========
Run                                Empty cache  Full cache   Build
================================== ============ ============ ========
t1_smoke, M = 256                  73.6 s       12.1 s       61.5 s
lb_z_back_to_back s86, M = 256     76.9 s       70.2 s       6.7 s
unit qsn_shifter, M = 8            4.8 s        1.7 s        3.1 s
================================== ============ ============ ========

The cache keeps two files a build, an image written in the first seconds
of a run and compiled code written when a run ends. The files kept agree
with the far smaller saving on the loopback build, which keeps a 675 MB
image and 38 MB of code, where the variant B build at M = 256 keeps a
310 MB image and 667 MB of code.

In the run of section 8.1 the first four jobs were t_target s5 and s28,
which share a build, and lb_pauses s41 and lb_sync_set s38, which share
another, so each of these two builds was compiled twice. The same happens
under CI wherever two runs of one build start before the first of them
ends.

8.3 Cuts
--------

The cuts below change no run, check or plusarg. The same runs are made
with the same seeds, and the run names are unchanged.

===================================== ===================================================== ==========================
Cut                                   Effect                                                Measured
===================================== ===================================================== ==========================
first run of each build alone         the other runs of a build wait for its first run      61.5 s of processor time
                                      (its lead) without holding a job, so every build      for each second compile
                                      is compiled once, and the leads of the builds at      of the variant B build
                                      M = 256 are short runs                                at M = 256
two build threads                     ``--build-threads 2``, for the build that the other   t1_smoke at M = 256 on an
                                      runs of it wait for                                   empty cache, 207 s wall
                                                                                            on one thread, 119 s on
                                                                                            two, same processor time
stream replays share a build          the two replays no longer define DMG_R=2 where the    one build of the loopback
                                      list runs build at the package default R = 2          testbench at M = 32
long runs first                       ranked by measured time, with lb_j_change s62 and     order only
                                      t_codec_walk s34 added
faster girth checker                  the checker keeps its walks as bitsets over their     girth self-test alone,
                                      start edges, and the table search sums walks per      107 s wall before, 15 s
                                      column and row and steps only the use counts a walk   after, same 2,845 checks
                                      can reach; the checks, tables and verdicts are the    and verdicts
                                      same
===================================== ===================================================== ==========================

The job seconds of ``make test -j4`` after these cuts were not measured,
because the regression of section 8.1 ended too late for a second one.

The girth self-test times were taken one run at a time on the same
machine, under a load of 10 to 17 before the change and about 19 after it.
Its 476 s in section 8.1 is the old checker under the regression's load.

8.4 Shortened Runs
------------------

No run was shortened. The coverage data is recorded at M = 32 alone, so it
cannot show that the later frames of a run at M = 256 reach nothing new,
and those runs hold half of the processor time.

8.5 Other Checks
----------------

The proofs, the coverage, the lint and the mutants were measured one
target at a time at -j3 on the same loaded machine, and their own pages
give the split of each job (Deming-LDPC Formal Proofs, section 5,
Deming-LDPC Coverage, section 5, and Deming-LDPC Lint, section 3). One cut
was made. The write-back proof uses Bitwuzla, whose induction step at
depth 8 closes in about a third of the processor time of Yices, with the
same checks, tasks and depth. The settle proof at R = 2, complete since
this release, takes under a minute where the bounded proof of release 1.6
took 217 s.

=========== ==== ================== ================== ===========================================
Check       Jobs Before, job s      After, job s       Where the time goes
=========== ==== ================== ================== ===========================================
formal      36   4,433              about 3,590        exit-order front end (879 s of 1,318 s in
                                                       its six tasks at R = 2), write-back
                                                       induction
coverage    27   3,553              3,553              C++ build of the five coverage builds
                                                       (730 s of the top-level build)
lint        5    769                769                Verilator at M = 256, 346 s and 359 s
mutants     117  589                589                96 mutant runs 436 s, 21 base runs 154 s
=========== ==== ================== ================== ===========================================

The formal figure after the cut adds the nine write-back tasks of CI, run
again with Bitwuzla (661 s against 1,507 s), to the other 27 jobs as they
were measured before. No proof task, depth, lint build, coverage run or
mutant row was dropped or changed otherwise.

8.6 Two-Core Run
----------------

``.ci/run`` of release 1.7 ran once on a fresh clone of commit
``6981e54``, by ``env -i PATH="$PATH" HOME="$(mktemp -d)" TERM=dumb
CI=true taskset -c 0,1 ./.ci/run``, with nothing else running on the
machine. It passed every check in 2,630 s (43.8 minutes), against the aim
of 80 minutes and the 5,772 s of release 1.6. The figures below are its own
summary. The checks share one pool of two jobs, so the whole run is the
sum of their job seconds over two, and each check's span is close to the
whole run.

=========== ==== ============== ============== ===========================
Check       Jobs Job seconds    Release 1.6    Ratio
=========== ==== ============== ============== ===========================
regression  263  2,461          5,309          0.46
proofs      36   1,198          3,100          0.39
coverage    27   969            2,020          0.48, no cut
lint        5    323            502            0.64, no cut
mutants     117  284            534            0.53
synth. lint 4    7              26             −
=========== ==== ============== ============== ===========================

The coverage and lint checks were not cut and still took about half their
job seconds of release 1.6, and the regression fell by about as much, so
most of the fall comes from the machine of this run and not from the cuts
of section 8.3. How much each cut gave was not measured on two cores.
Scaled by the coverage and lint ratios, the run would take about 91 and 68
minutes on the machine of release 1.6 (known issue K30).

