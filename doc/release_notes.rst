==========================================
Deming-LDPC Release Notes
==========================================

.. Ruled banner: release_notes.rst : contents, figures and limits of release 1.7

1 Release
=========

This is release 1.7 of Deming-LDPC, a streaming codec for a terminated,
periodic time-variant quasi-cyclic spatially coupled LDPC code on the
(4,8)-regular or, chosen for each frame, the (3,6)-regular protograph, with
a circulant size Z of 64, 128, 192 or 256 chosen for each frame on
circulants of M = 256 lanes. The decoder is a windowed layered offset
min-sum decoder with two row processors that takes 32 six-bit LLRs per
cycle, never stalls, and emits every position exactly (W+2)·P cycles after
its first beat was due.
The encoder codes each parity column in the slot before the slot that sends
it. The block runs on one 96 MHz clock in IHP SG13G2.

Software reads the release from the VERSION register at offset 0x01C,
which holds 0x00000107 (major 1, minor 7) in both variants, and the build
from the CAPABILITY register at 0x050 (Deming-LDPC Interface, section 3.2).
``sw/dmg_regs.h`` names them ``DMG_VERSION`` and ``DMG_CAPABILITY``.

1.1 Changes from release 1.6
----------------------------

This release adds no feature. It settles one rule of the specification,
registers one more output bit, merges helpers that were written twice,
closes the settle proof and two coverage holes, and shortens the checks of
continuous integration. The changes are listed below.

- With CTRL.SYNC_SET = 1, a marked start of frame that is dropped because
  the pending set changes W or P, at the change or in the wait for idle,
  now claims the pending set. The first start of frame that finds the
  decoder idle then takes the set, marked or not (Codec Specification,
  section 8.3). Release 1.6 accepted that start of frame with the old set
  and kept the set pending, so the frames coded with the new set were
  decoded with the old one.
- The UNSAT bit of the decoder's TUSER is loaded into the output register
  with the rest of TUSER, in the same cycle as before. The port audit found
  two output ports that still do not come straight from a flop,
  ``apb_prdata`` and ``s_info_tready`` (known issue K35).
- The shift rule of APPLY (SHIFT_RANGE) and the code table's take
  assertions call one package function, the exit formatter takes its beat
  numbers from the package, and the settle unit carries each issue step
  through one delay line from its formation to its write-back. No port
  changes in any cycle.
- The write-back's saturating adds return once at the end, so the coverage
  tool counts their arms, with the same result for every operand.
- The constraint file times every path from ``rst_n``, so timing with
  the file as delivered checks recovery, removal and the reset term of
  ``s_info_tready``. Synthesis and the layout up to the clock tree cut
  these paths in their own scripts, because the reset net is unbuffered
  until then.
- A random early-stopping run of the testbench again fails when the model
  skipped no issue, and its draw holds ES = 1 in at least one set of every
  run.
- VERSION reads 0x00000107.

With SYNC_SET = 0, or with no marked frame dropped, every output of
release 1.6 is unchanged.

1.2 Changes from release 1.5
----------------------------

Parity can be punctured at a rate that software chooses, so a shorter P
carries more information at the same line rate (Codec Specification,
section 13). The changes are listed below.

- The configuration set holds four masks PM[0] to PM[3] of 8 bits, one for
  each phase t mod 4 of a frame's positions, tail positions included. A set
  bit leaves that parity beat unsent. The masks are part of the frame
  context, so frames with other masks run back to back, and a change of
  masks needs no idle decoder.
- A position sends its information beats at cycles 0 to 2Q−1 and its sent
  parity beats back to back from cycle 2Q, on the line input, the coded
  output and the soft output alike. TLAST marks the last sent beat of
  position L−1.
- APPLY refuses a mask that punctures every parity beat of a phase (new
  status code 12, PUNCT_ALL), and FIT_BEATS now asks for P ≥ 3Q and
  P ≥ 2Q plus the most parity beats that a phase sends, which is 4Q ≤ P
  without puncturing. P = 12 fits Z = M with half the parity punctured.
- The decoder enters a punctured LLR as 0 without a cadence error and
  leaves punctured bits out of the corrected-bit count. Variant B sends
  the posteriors of the sent beats only. Variant A's hard decisions are
  unchanged.
- The encoder still computes every parity beat and sends the unpunctured
  ones.
- New registers CFG_PM (0x054), DEC_ACTIVE_PM (0x058) and ENC_ACTIVE_PM
  (0x05C). VERSION reads 0x00000106.
- The Codec Specification gives a nested family of five members, from no
  puncturing to half the parity of every phase, with the smallest P of
  each member at every Z.

With every mask 0 every output of release 1.5 is unchanged.

1.3 Changes from release 1.4
----------------------------

Early stopping now works row block by row block. The field ES, its place in
the frame context and the registers are those of release 1.4, and the
changes are listed below (Codec Specification, section 12).

- Every visit of a row block yields a read flag and a changed flag, each on
  its own row processor. The changed flag is now also raised by a
  write-back of exactly 0, and a posterior that both row blocks of a pair
  update counts for both. Their flags are known F = 6 cycles after the
  issue.
- Every row block of the window holds a settled bit. A visit that neither
  reads an unsatisfied check nor changes a decision sets it, a disturbing
  visit clears it for the row block and its neighbours one to three
  positions away, and flags of a row block that has left the window are
  dropped, so a first visit always runs.
- An issue of a frame with ES set is skipped when its row block is settled
  and no neighbour's write-back is in the store with its flags still
  unknown. The decision is made in a new unit, ``dmg_settle``, from flops,
  two clocks before the issue.
- The pass state of release 1.4 is removed from the sequencer, and with it
  known issue K32. VERSION reads 0x00000105.
- On noise-free frames at the reset set 13 of the 16 issues of a row block
  are skipped. At W = 16, I = 2 and with I = 1 skips fall in every slot
  after a row block's first.

With ES = 0 every output of release 1.4 is unchanged.

1.4 Changes from release 1.3
----------------------------

The configuration set gains the field ES, which enables early stopping for
the frames decoded with the set. The changes are listed below.

- ES belongs to the frame context with J, Z and the table, so frames with
  ES set and clear run back to back with no idle decoder, and a window can
  hold both (Codec Specification, section 12). The encoder carries ES with
  its set and does not use it.
- Every issued row block yields a read flag, formed from the signs that its
  check units see (lanes below Z, present edges, a posterior of 0 counting
  as unsatisfied), and the write-back finds whether it changed a hard
  decision. A pass is clean when no row block of it, on either processor
  and of any frame, raised either flag. Its state is known F = 6 cycles
  after its last issue step, and every later issue of the slot whose frame
  has ES set is skipped. Pass 0 always runs, and a frame with ES clear is
  never skipped.
- A skipped issue is a bubble. The issue register, the store selects and
  every pipeline register of the shifters, row processors, check units and
  write-back hold their value, so the datapath does not toggle. No clock
  gate is used. Capture, syndrome, output and the (W+2)·P latency are
  unchanged.
- CFG_ES (0x03C, reset 0) joins the shadow set, DEC_ACTIVE and ENC_ACTIVE
  show ES in bit 15, CNT_SKIP (0x0A0) counts the skipped row blocks three
  cycles after their issue cycle, and VERSION reads 0x00000104
  (Deming-LDPC Interface, section 3.2).
- With W = 8, I = 2 and two row processors (the reset set) the state of
  pass 0 is known only after pass 1 has issued its last step, so nothing
  is skipped there. Skips come with longer passes or more iterations, for
  example the last two steps of pass 1 at W = 16, I = 2.

With ES = 0 every output of release 1.3 is unchanged, and every line of the
release 1.3 regression passes with the register expectations updated for
VERSION and the two new addresses.

1.5 Changes from release 1.2
----------------------------

A build parameter R sets the number of row processors, 1 or 2, and both
shipped tops are built with R = 2. The changes are listed below.

- W_MAX is 8·R, so W runs from 4 to 16 in the shipped build. The window
  LLR store holds W_MAX + 4 = 20 banks and the check-message store
  W_MAX = 16 entries. CFG_W is five bits wide in every build, and APPLY
  refuses a W above W_MAX with W_RANGE.
- Pair issue: issue step m of pass i, at cycle A + i·S + m, sends window
  index R·m + p to processor p, so a pass takes N = ⌈W/R⌉ steps and
  S = max(N, D). The fit rules use N in place of W (Codec Specification,
  sections 2 and 5.1). W = 16 with I = 2 fits P = 16.
- Both row blocks of a pair read the stores as they stand at the issue, and
  their write-backs land together D cycles later. A posterior that both
  update becomes sat(sat(λ + δ0) + δ1), processor 0 first (section 6.4).
  The store has one issue read port and one write-back port per processor,
  and no bank takes two writes in a cycle.
- The decoder keeps R + 1 frame contexts, three in the shipped build, so
  three frames of L = 16 can be in flight at W = 16 (section 8.1).
- The encoder leaves 19 empty slots after reset and before a set that
  changes W or P, in every build, so a receiver with two row processors at
  W = 16 drops no frame of a one-processor transmitter (section 11.4). This
  is the one change of release 1.2 behaviour in a build with R = 1: the
  gaps were W_MAX + 3 = 11 slots there.
- CAPABILITY (0x050) gives R, W_MAX and M. VERSION reads 0x00000103.
  DEC_ACTIVE and ENC_ACTIVE carry W[4] in bit 11, so they read as before
  for every W below 16, and PARAM's four-bit W_MAX field reads W_MAX mod 16.
- For J = 3 the Codec Specification now recommends W = 16, I = 2 in a
  two-processor build, which meets the error-rate target (section 3.1).

A build with R = 1 decodes exactly as release 1.2. Its regression subset
(the lines of ``dv/tests.list`` marked ``r1``), lint, elaboration and the
decoder proofs run in CI besides the shipped R = 2 build.

1.6 Changes from release 1.1
----------------------------

The configuration set gains the field Z, the circulant size of a frame,
Q·M/4 with Q = 1 to 4, and P now runs from 8. The changes are listed
below.

- A position holds 2Z bits in lanes 0 to Z−1 of each column and takes 4Q
  line, soft and coded beats and Q information and hard-decision beats. A
  tail position sends beats 2Q to 4Q−1, its latency reference and both its
  outputs start at cycle 2Q, and TLAST marks beat 4Q−1 of position L−1
  (Codec Specification, sections 4 and 5.3).
- Every rotation is a QSN network modulo Z: the 16 shifters of the row
  processor, the 8 rotations of the exit syndrome and the encoder's
  rotator. The check units of lanes Z and above are masked, the slotter
  commits those lanes as 0, and the syndrome, the corrected-bit count and
  every output ignore them (sections 6.2, 6.3 and 7).
- Z belongs to the frame context with T, J, L, I and the table, so frames
  of every size run back to back with no idle decoder.
- P runs from 8 to 255, and a set fits only when 4Q ≤ P besides the two fit
  rules. The commit of position g is at cycle C−1 of slot g+1 for every P,
  which is the release 1.1 cycle at P = 16, and an assertion in the decoder
  core checks that no issue reads a bank before its commit. The exit
  capture moved from cycle 5 to cycle 4 of the slot, which no port shows,
  so that the counts of a position are ready for its first beat at P = 8.
- The encoder computes the parity of every position in the slot before it
  is sent, at every Z, so the cutoff of slot s moved one slot earlier, to
  cycle P−2 of slot s−2 (section 11.2). This is the one change of release
  1.1 behaviour at Z = M: TREADY, the frame starts and the late beats follow
  the earlier cutoff. The buffer stays 8 beats.
- CFG_Z (0x038, reset M) joins the shadow set, DEC_ACTIVE_L and
  ENC_ACTIVE_L show Z from bit 16, and APPLY_DEC and APPLY_ENC refuse a set
  with status codes 9 (Z_RANGE), 10 (SHIFT_RANGE, an entry in use at or
  above Z) and 11 (FIT_BEATS, 4Q above P), checked after the codes of
  release 1.1. P_RANGE now refuses P below 8, so a set of release 1.1 with
  P from 8 to 15 is refused with FIT_SLOT, FIT_WB or FIT_BEATS instead of
  P_RANGE.

With Z = M, J = 4 and P of 16 or more, no decoder output of release 1.1
changes. Every variant B line of the release 1.1 regression passes on this
release, with the testbench's register expectations updated for VERSION,
CFG_Z, the Z field of DEC_ACTIVE_L and the P range. The shipped and recommended tables are for
Z = M, and no table is given for a smaller Z.

1.7 Changes of release 1.1
--------------------------

The configuration set gains the field J, which selects the protograph of a
frame: 4 for (4,8), the reset value, and 3 for (3,6). The changes are
listed below.

- Row block t joins positions t−J+1 to t, so its degree is 2J, and table
  entries with j ≥ J are ignored (Codec Specification, section 3).
- The last J−1 positions of a frame are tail positions. Their information
  columns are zero, not sent and pinned, and the tail flag, the tail
  cadence, the latency reference, the encoder's last information position
  L−J and its information TLAST follow J. The rate is (L−J+1)/(2L).
- The exit syndrome of row block t covers positions t−J+1 to t, and the
  encoder's σ takes the 2J−1 other contributions of the row block.
- J belongs to the frame context with T, L, I and the table. Both sides
  take it at a frame boundary, no idle decoder is needed, and frames of
  both protographs run back to back in both directions.
- CFG_J (0x034, reset 4) joins the shadow set, DEC_ACTIVE and ENC_ACTIVE
  show J in bits 14:12, and APPLY_DEC and APPLY_ENC refuse any J other than
  3 or 4 with status code 8 (J_RANGE), checked after the codes of release
  1.0, so every set that release 1.0 refused keeps its code.
- The Codec Specification, section 3.1, recommends a (3,6) table: the
  shipped T = 3 table with its entries j = 3 unused, of girth 10 at
  M = 256.

With J = 4 every output of release 1.0 is unchanged. A comparison of the
release 1.0 model with the release 1.1 model at J = 4 over a million cycles
per variant found no difference outside the J field of the ACTIVE
registers. The encoder proof, undecided in release 1.0, is now proved by
complete k-induction and runs in ``make formal``. The sequencer registers
its issue request once, the gate-level check is bound once for both tops,
and the two proof harnesses share their reset start.

2 Contents
==========

Both variants share one decoder core. Its units and their files are listed
below.

=========================== ================================================ =======================================
Unit                        Function                                         Files
=========================== ================================================ =======================================
input slotter               cadence check, saturation, tail pinning, commit  ``dmg_slotter.sv``
code-table unit             shadow and active tables, issue and encoder      ``dmg_code_table.sv``
                            lookups
window LLR store            W+4 positions of 512 posteriors, in flops        ``dmg_llr_store.sv``
check-message store         min1, min2, index and signs per check, in flops  ``dmg_msg_store.sv``
QSN shifters                rotation of lanes 0 to Z−1 by any shift below Z  ``dmg_qsn_shifter.sv``,
                                                                             ``dmg_qsn_network.sv``
row processors              R = 2 of 256 offset min-sum check units of       ``dmg_row_processor.sv``,
                            degree 8, D = 5                                  ``dmg_check_unit.sv``
delta write-back            saturating adds of new minus old messages, the   ``dmg_delta_writeback.sv``
                            pair order planned at the issue
schedule sequencer          W·I row blocks per slot in pairs, window slide,  ``dmg_sequencer.sv``
                            frame edges
settle unit                 settled bits of the window, early-stopping skip  ``dmg_settle.sv``
exit unit                   capture, hard decisions, syndrome, corrected     ``dmg_exit_syndrome.sv``,
                            bits, output format                              ``dmg_exit.sv``
streaming encoder           information buffer of 8 beats, parity, coded     ``dmg_enc_input.sv``,
                            output (variant A)                               ``dmg_encoder.sv``
register file               APB4 access, shadow set, counters, interrupt     ``dmg_regfile.sv``,
                                                                             ``dmg_reg_events.sv``
=========================== ================================================ =======================================

The RTL is about 9,700 lines of SystemVerilog in ``rtl/``. Both stores are
built from flops, not from SRAM macros, because every issue step reads up
to five whole banks while the write-back rewrites up to five others in the
same cycle.

3 Variants
==========

The two shipped tops differ in their outputs, as listed below. Both have
the clock, the active-low reset, the line input (AXI4-Stream without
TREADY), the APB4 slave and the level interrupt (Deming-LDPC Interface,
section 2).

========= ================== ============================================================
Variant   Top                Ports beyond the common set
========= ================== ============================================================
A         ``dmg_codec_top``  ``s_info`` (64-bit information with backpressure),
                             ``m_coded`` (32 coded bits per cycle), ``m_hard`` (four
                             64-bit hard-decision beats per position, UNSAT flag)
B         ``dmg_rx_top``     ``m_soft`` (32 posteriors of 8 bits per cycle, both columns)
========= ================== ============================================================

The file lists are ``rtl/dmg_codec.f`` and ``rtl/dmg_rx.f``. The macro
``DMG_M`` sets the circulant size (256 shipped, 32 for layout, 8 for
proofs), and ``DMG_R`` the number of row processors (2 shipped, 1 for a
smaller build).

4 Measured Figures
==================

The figures below were measured on the sources of this release, in the
shipped build with two row processors unless the setting names R = 1, up
to the gate-level runs. The synthesis at M = 32, the layout, the
equivalence of the routed netlists and the gate-level runs were made at
commit ``66684b0``. Later commits change no file of ``rtl/`` or
``tools/``, and in ``syn/`` only the layout's report script, which prints
the same figures from those layouts. The rows after them were measured on release 1.3 and were
not rerun, except where the README's measured results say otherwise. Each
names the make target that measured it.

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 26 30 30 14

   * - Figure
     - Setting
     - Result
     - Target
   * - regression
     - unit, model, script, proof-check, top-level and replay runs at
       M = 8, 32 and 256, with the runs that drop a marked frame under
       SYNC_SET (``t_sync_claim``, the ``lb_sync_set`` lines with
       ``+CUT=1``), the cutoff-cycle case of the encoder input and the six
       early-stopping random runs, each of which holds ES = 1 in at least
       one set and fails unless the model skipped an issue
     - 263 runs passed, 0 failed, no known issue
     - ``make test``
   * - claim of a pending set under SYNC_SET
     - variant B at M = 32 and 8 (four cases each), loopback at M = 32 and
       8 across the cut past the dropped frame to the frame that takes the
       set
     - every output beat, TUSER and APB read equal to the model, the set
       taken by the frame that the Codec Specification, section 8.3, names
     - ``make test`` (t_sync_claim, lb_sync_set)
   * - continuous integration on two cores
     - fresh clone, empty HOME, ``taskset -c 0,1``, nothing else running
     - every check passed in 2,630 s (43.8 minutes), aim 80 minutes
       (known issue K30)
     - ``.ci/run``
   * - puncturing against the model
     - directed runs of both variants (one parity beat a phase with L−1
       in every phase, refusals, the family at P = 12 and 9, slot drop at
       the smallest P, mask changes, cadence, early stopping, reset,
       registers) and random and loopback runs with masks drawn
     - every output beat and its cycle, TUSER, TLAST and every APB read
       equal to the model, every coded frame H·c = 0 on the full codeword
       that the encoder computed
     - ``make test`` (t_pm_*, lb_punct_*)
   * - slot-drop run at the smallest fitting P with puncturing
     - W = 6, I = 2, P = 12, Z = M, family member 4, 64 frames, M = 32
     - 4,096 positions out over 4,104 slots, none dropped, latency 96
       cycles for every position
     - ``make test`` (t_pm_slot_drop)
   * - BER of the puncturing family, random codewords
     - members 0 to 4 (rate 0.488 to 0.656), J = 4, L = 64, R = 2, the
       reset set and W = 16, I = 2, 1,024 frames a point
     - gaps 0.31 to 0.09 dB at the reset set and −0.13 to −0.52 dB at
       W = 16, all met (known issue K31)
     - ``make ber``
   * - coverage
     - M = 32, R = 2, the 22 selected runs of CI
     - lines 100.0 % (503 of 503), branches 99.8 % (513 of 514), bins
       235 of 235; the one missed branch is the setting of the claim,
       whose runs are outside the selection (known issue K29)
     - ``make coverage``
   * - proofs
     - 27 tasks at M = 8 with ES, the visit flags and the puncturing
       masks free, and 9 mutant proofs, in CI
     - all complete by k-induction, the settle task at R = 2 too, at
       depth 3, with row blocks numbered modulo 16 (known issue K33)
     - ``make formal``
   * - mutants (deliberate test bugs, each on a copy)
     - 96 rows, 6 drawn from the lines of puncturing, rows moved to the
       lines of this release
     - 87 killed, 7 proved equivalent, 2 waived
     - ``make mutants``
   * - synthesis of variant B at 96 MHz
     - M = 256, R = 2, final sources
     - 5.23 M cells, 63.1 mm², met by 0.41 ns by the layout estimate,
       every register-file endpoint met, static −0.046 ns at 13
       write-back endpoints (a miss after one attempt, known issue K7)
     - ``make synth``
   * - synthesis of variant A at 96 MHz
     - M = 256, R = 2, final sources
     - 5.18 M cells, 62.4 mm², met by 0.25 ns by the layout estimate,
       static +0.144 ns, no negative endpoint
     - ``make synth``
   * - synthesis at M = 32
     - both tops, the netlists of the layout
     - met by the layout estimate with 0.72 ns (B) and 0.38 ns (A) to
       spare
     - ``make pnr``
   * - layout at 96 MHz
     - M = 32, R = 2, both tops, slow and fast corners, every path from
       ``rst_n`` timed
     - routed, 0 DRC, setup +0.418 ns (B) and +1.248 ns (A), hold
       +0.133 ns and +0.164 ns, recovery +0.418 ns and +1.285 ns, removal
       +0.649 ns and +0.634 ns, ``rst_n`` to ``s_info_tready`` +1.265 ns
       setup and +1.527 ns hold (A)
     - ``make pnr``
   * - routed netlist against RTL
     - both tops, M = 32
     - equivalent
     - ``make eqcheck``
   * - gate-level runs
     - both tops at M = 32, 11 runs, one with puncturing (variant B) and
       two with early stopping
     - every run passes against the model, control outputs known after
       reset (known issue K34)
     - ``make gls``
   * - latency of every position
     - every run of ``dv/tests.list``
     - exactly (W+2)·P, variation 0 cycles
     - ``make test``
   * - slot-drop target
     - W = 6, I = 2, P = 16, L = 64, M = 256
     - 64 frames, no slot dropped, latency 128 cycles min and max
     - ``make test`` (t_target)
   * - slot-drop run at the widest window
     - W = 16, I = 2, P = 16, L = 64, M = 32
     - 64 frames, no slot dropped, latency 288 cycles min and max
     - ``make test`` (t_target)
   * - slot-drop run at P = 8
     - Z = M/2, W = 8, I = 1, P = 8, M = 32
     - 64 frames, no slot dropped, latency 80 cycles
     - ``make test`` (t_z_target)
   * - one-processor transmitter into a two-processor receiver
     - coded stream of an R = 1 build across a change of P, replayed into
       an R = 2 decoder at W = 16, M = 32
     - no frame dropped, every frame against the model; with two empty
       slots removed the frame is dropped and counted
     - ``make test`` (lb_record, lb_replay)
   * - bit-exact against the model
     - every top-level run, R = 2 and the R = 1 subset, J = 3 and 4, every
       Z, P from 8
     - every output beat and its cycle, TUSER, TLAST, TREADY, ``irq`` and
       every APB read
     - ``make test``
   * - H·c = 0 of every coded frame
     - every variant A and loopback run
     - every frame checked at its J and Z
     - ``make test``
   * - BER gap to flooding sum-product at 1e-4
     - reset set, L = 64, J = 4, pair issue
     - 0.32 dB (required 0.5 dB); 0.22 dB with one processor
     - ``make ber``
   * - BER gap to flooding sum-product at 1e-4
     - W = 16, I = 2, P = 16, L = 64, J = 4
     - −0.11 dB, met (the reference stops after 50 iterations)
     - ``make ber``
   * - BER gap to flooding sum-product at 1e-4
     - W = 16, I = 2, P = 16, L = 64, J = 3, recommended (3,6) table
     - 0.11 dB, met
     - ``make ber``
   * - BER gap to flooding sum-product at 1e-4
     - reset set, L = 64, J = 3, recommended (3,6) table
     - 0.82 dB (0.60 dB with one processor), missed (known issue K23)
     - ``make ber``
   * - BER gap to flooding sum-product at 1e-4
     - W = 6, I = 2, P = 16, L = 64, J = 4, one processor
     - 0.75 dB, missed (known issue K2), release 1.1 figure
     - ``make ber``
   * - line and branch coverage
     - M = 32, R = 2, 111 top-level and 9 unit runs
     - 99.0 % and 99.5 % after exclusions (known issue K29)
     - ``make coverage``
   * - cover point bins
     - same runs
     - 210 of 210 reachable bins
     - ``make coverage``
   * - exit order, write-back, copy of W
     - M = 8, R = 2 (W up to 16) and R = 1, J = 3, 4 and changing, Z = 2
       to 8, P = 8
     - proved (complete k-induction)
     - ``make formal``
   * - encoder beat order and grid
     - M = 8, J = 3, 4 and changing, Z below M and changing
     - proved (complete k-induction)
     - ``make formal``
   * - mutants
     - 76 one-line faults, 16 drawn from this release's lines
     - 67 killed, 7 proved equivalent, 2 waived
     - ``make mutants``
   * - synthesis, variant B
     - M = 256, slow corner, 96 MHz
     - 4.89 M cells, 60.3 mm², met by 0.04 ns (layout estimate), static
       +0.15 ns
     - ``make synth``
   * - synthesis, variant A
     - M = 256, slow corner, 96 MHz
     - 4.82 M cells, 59.6 mm², met by 0.04 ns (layout estimate), static
       −0.42 ns in the encoder's rotator (known issue K7)
     - ``make synth``
   * - synthesis, variant B, one row processor
     - M = 256, R = 1, slow corner, 96 MHz
     - 2.26 M cells, 29.1 mm², met by 0.02 ns (layout estimate), static
       +0.50 ns
     - ``make synth SYNTH_R=1``
   * - layout, variant B
     - M = 32, slow and fast corners
     - 629,844 cells, every net routed, 0 DRC, setup +0.439 ns, hold
       +0.178 ns (fast)
     - ``make pnr``
   * - layout, variant A
     - M = 32, slow and fast corners
     - 632,516 cells, every net routed, 0 DRC, setup +1.061 ns, hold
       +0.154 ns (fast)
     - ``make pnr``
   * - routed netlist against RTL
     - both tops, M = 32
     - equivalent
     - ``make eqcheck``
   * - gate-level tests
     - both tops, M = 32, from X, every Z and W = 16
     - 8 runs passed, control outputs known after reset
     - ``make gls``

The details are in the Deming-LDPC Synthesis Results, the Deming-LDPC
Layout Results, the Deming-LDPC Coverage Results, the Deming-LDPC
Error-Rate Study and ``formal/README.rst``.

5 Known Issues
==============

The issues that remain in this release are listed below, with the reason
each neither corrupts data nor hangs the block. The full text is in the
Deming-LDPC Known Issues.

==== ============================================== ==========================================================
Id   Issue                                          Why it stays
==== ============================================== ==========================================================
K2   BER target missed at W = 6, I = 2, P = 16      a decoding margin of that setting, met at the reset set
K6   shipped table has girth 6 at M = 8             the requirement is girth 8 at M = 256, which is met
K7   variant B static −0.046 ns at 13 write-back    both tops meet by the estimate at M = 256, variant A
     endpoints at M = 256, small margins, no        meets every static endpoint, and both layouts at M = 32
     layout at that size                            meet at both corners
K8   a far decoder in a long old frame drops the    the early start of frame is a counted cadence error, and
     encoder's first frames after its reset         the decoder takes the next one that finds it idle
K9   first frame after an encoder reset coded with  a rule of use stated in the Codec Specification, 8.4
     the reset set if the source sends early
K12  one pending set under SYNC_SET                 a rule of use stated in the Interface, 4.2
K14  coded monitor takes frame starts from the      a test limit; the model compares every coded beat
     output
K15  package functions have no coverage points      a limit of the coverage tool
K18  two loopback checks depend on random draws     a test limit; every beat is compared with the model
K19  variant A far decoder's UNSAT checked by the   a test limit
     model only
K20  ``$past`` in generate loops under Verilator    no assertion of the release uses the pattern
K21  two timing rearrangements checked by           every simulation checks them, and every output is
     assertions, not proved                         compared with the model
K23  BER target missed at J = 3 with the reset set  W = 16, I = 2, recommended for J = 3 with two row
                                                    processors, meets it
K26  no table and no error rate for Z below M       the tables are for Z = M, and software brings its own
K27  some checks of the circulant sizes rest on     a test limit; every beat is compared with the model
     the model, on assertions or on one Z per proof
K28  the order of a pair's write-backs shows in a   a test limit; staged rails and t_r_rails check it
     random frame only where a sum saturates
K29  the branch that sets the claim of a pending    a test limit; the runs that reach it are in the
     set has no hit in the coverage selection       regression, every beat against the model
K30  two-core CI time measured on this machine      the run passed in 43.8 minutes, and in 13.1 minutes on
     only                                           eight cores; the share of the cuts is not known
K31  early-stopping and puncturing rows of the      a study limit; every row meets its target
     error-rate study ran with 1,024 frames a point
K33  parts of early stopping rest on simulation,    a proof limit; every skip and flag is compared with
     the settle proof numbers row blocks modulo 16  the model in simulation
K34  parts of puncturing rest on the model, on      a test limit; every beat is compared with the model and
     boundary cases or on proofs of beat counts     every coded frame is H-checked in full
K35  ``apb_prdata`` and ``s_info_tready`` not       both are compared with the model in every run and timed
     straight from a flop                           by synthesis and layout
K37  t_random with ``+PMRANDOM=1`` fails a draw     a test limit that fails a run and never passes one
     without a punctured set
==== ============================================== ==========================================================

No listed issue corrupts data or hangs the block when the rules of use in
the Codec Specification and the Interface are kept. K9 and K12 describe
what happens when software breaks them.

6 Not Run
=========

The following checks were not run for this release:

- Layout, hold timing, the fast corner and equivalence at M = 256. Only
  synthesis and its estimate cover the full size.
- A second synthesis attempt of variant B at M = 256 at the static figure
  (known issue K7).
- ``make coverage-full`` on the sources of release 1.7; the coverage
  selection was not generated again.
- The error-rate study of puncturing at J = 3, at Z below M, with one
  row processor and with early stopping.
- Synthesis of variant A with one row processor, and layout, equivalence
  and gate-level runs of any build with one row processor.
- KLayout DRC and LVS with the kit's decks. The router's DRC and antenna
  checks are the only physical checks.
- Gate-level runs with timing (SDF), of the routed netlist, of the
  loopback bench, and at M = 8 and 256. No gate-level run was chosen to
  decode frames at J = 3.
- The BER study at W = 6, I = 2 with pair issue, at any Z below M, and of
  the (3,6) sets that R = 2 fits other than W = 8 with I = 3, W = 10 with
  I = 3 and W = 16 with I = 2.
- A proof of the encoder's parity values or of the pair's write-back
  values. The proofs drop data values.
- A measured power figure. The layout gives the flow's estimate only.
