==========================================
Deming-LDPC Design Review
==========================================

.. Ruled banner: design_review.rst : review findings, fixes and covering tests

1 Findings
==========

The architecture was reviewed before design work by reading concrete cases
through it: operations meeting on one state, full queues, errors, resets
and mode changes in mid-operation, and its budgets. Each finding below held
for the plan as reviewed. The table gives the failing case, its severity,
the fix now in the Deming-LDPC Codec Specification, and the test or run
that covers it. Rows E1 to E5
come from the same kind of review of the encoder's rules (Specification 11)
and the register event cycles (Interface 4.6 and 4.7).

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A tail position sends beats 8 to 15 only. With its output at cycle 0
       of the output slot, W = 6, P = 16 and L = 64, position 61 left after
       120 cycles instead of 128.
     - high
     - Tail outputs start at cycle 8, and latency counts from the cycle at
       which the first beat is due (Specification 5.3).
     - the latency check on every position of every top-level test;
       formal exit-order proof
   * - R2
     - With one capture buffer, A = 0, D = 5 and X = 2, the capture of t+1
       overwrote t while t was being sent.
     - high
     - The exit unit double-buffers its capture in both variants, and D is
       at least 3 (Specification 5.3).
     - t_corners (W = 4, I = 1, tails, back-to-back frames)
   * - R3
     - One lane rule for all streams put information bit 32 on two lanes
       of the 64-bit streams and bits 160 to 255 on none.
     - high
     - The information and hard-decision streams carry bit k·(M/4)+i on
       lane i of beat k (Specification 4).
     - t_codec_walk (walking ones through encoder and decoder, every
       hard-decision bit against the information sent)
   * - R4
     - On a gap-free link a W, I or P change waiting for idle never landed,
       while the encoder switched tables, so every later frame was decoded
       with the old table.
     - high
     - I joins the frame context. A W or P change drops the frames that
       arrive before the decoder is idle and counts them. The encoder leaves
       W_MAX+3 empty slots before such a set (Specification 8.3, 11).
     - t_reconfig (decoder side); lb_wp_change
   * - R5
     - An encoder that starts a frame when data arrives put the start of
       frame off the grid of a draining far decoder, which dropped it.
     - medium
     - The encoder grid runs free from reset and frames start only at cycle
       0 of a grid slot (Specification 11).
     - lb_pauses
   * - R6
     - With one staging buffer at P = 16 and the commit at cycle 17, beat 0
       of the next position overwrote the staged position.
     - high
     - The slotter stages into two buffers used in turn.
     - t_corners (P = 16 and P = 17 back to back), t_target
   * - R7
     - After a reset under traffic at W = 8, P = 24, the decoder took the
       next start of frame with the reset values.
     - medium
     - After reset both sides run the reset-value set, and software restores
       another set before the next start of frame (Specification 8.4).
     - t_reset
   * - R8
     - At D = 7 with W = 6 and I = 2, each pass behaves like a flooding
       sweep, which puts the BER target at risk.
     - high
     - D = 5, and the BER study runs at the RTL's D before the pipeline is
       frozen.
     - make ber (BER Study)
   * - R9
     - Layout at M = 32 is estimated at 130,000 cells, past the 40,000-cell
       line.
     - medium
     - M = 32 is the reduced size for layout, run whole, or unit by unit
       from the same configuration if the router does not take it.
     - ``make pnr`` (both tops laid out whole at M = 32, Deming-LDPC
       Layout Results)
   * - R10
     - Banks of 4,096 bits and message entries of 5,376 bits written as
       arrays would be inferred as SRAM, which cannot serve four reads and
       four read-modify-writes per cycle.
     - medium
     - Both stores are registers with a write enable per bank or entry and
       explicit read multiplexers (Specification 6.5).
     - make synth (no memory inferred at M = 256)
   * - S1
     - Variant A with a line delay of 200 cycles. One APPLY switched the
       encoder at its frame start and the far decoder at a later, unrelated
       one, so a frame coded with the old table was decoded with the new.
     - high
     - Separate APPLY_DEC and APPLY_ENC. The encoder marks the first frame
       of a new set with TUSER bit 1, and with SYNC_SET the decoder takes a
       pending set only at such a frame, or, when that frame is dropped for
       a change of W or P, at the first frame that finds it idle
       (Specification 8.3).
     - t_sync_set (decoder side); lb_sync_set at line delays of 200 and
       1,500 cycles, and with empty slots cut so that the marked frame is
       dropped
   * - S2
     - After an encoder reset its new grid was out of phase with a far
       decoder still in its old frame, so two frames were lost.
     - medium
     - After reset the encoder leaves L+W_MAX+3 empty slots before its
       first frame (Specification 11).
     - lb_tx_reset, lb_resets
   * - S3
     - A late information beat could be used as the next position's first
       beat, shifting all later data while every frame stays a codeword.
     - medium
     - A missing beat keeps its place, is encoded as zero, and is discarded
       when it arrives late (Specification 11).
     - lb_info_errors
   * - E1
     - Far decoder with SYNC_SET = 1 and a P change pending, frames still
       arriving unmarked at the old set. Read literally, the first unmarked
       start of frame was dropped and the next one, finding the decoder
       idle, took P = 20 for a frame sent at P = 16.
     - high
     - Only a start of frame that would take the set (Specification 8.2) is
       dropped for a W or P change or takes the set when idle
       (Specification 8.3).
     - t_sync_set, lb_sync_set
   * - E2
     - Encoder reset while a far decoder at P = 24 (or L = 512) is inside a
       frame. The L_R + W_MAX + 3 empty slots at P = 16 end before that
       decoder is idle, so its first frames are dropped.
     - medium
     - None in the design. The empty-slot rule covers a far decoder on the
       reset set, and the specification states the loss for longer frames
       or slots (Specification 11.4).
     - t_codec_reset (the L_R + W_MAX + 3 empty slots after reset, against
       the model); lb_tx_reset (a far decoder on the reset set loses no
       frame). The loss with longer far frames is a stated limit (known
       issue K8) and is not run.
   * - E3
     - Encoder reset with the information source ready. The first beat is
       accepted before software can restore its set, so the first frame is
       coded with the reset set.
     - medium
     - None in the design. The set is bound by the first information beat,
       so software restores the encoder set before the source sends
       (Specification 8.4).
     - t_codec_reset (a first information beat in the first cycle after
       reset, coded with the reset set and compared with the model). The
       order software must keep is a stated limit (known issue K9).
   * - E4
     - A start of frame at cycle 0 of slot g_last+W+3 could be read as
       finding the decoder idle or busy, with different drops and takes.
     - medium
     - That start of frame finds the decoder idle (Specification 5.4).
     - t_counters (frame in the idle cycle)
   * - E5
     - ENC_EN = 0 with the next frame already buffered, the cycle in which a
       CTRL write lowers TREADY, and whether CNT_ENC_LATE adds one or every
       late beat of a cutoff, each had two readings.
     - low
     - ENC_EN stops the next first beat only, acts from the cycle after the
       write, and a cutoff adds all its late beats (Specification 11.8,
       Interface 4.4 and 4.7).
     - t_codec_regs, variant A error tests; lb_enc_enable (ENC_EN in
       mid-traffic), lb_info_errors (CNT_ENC_LATE at the end of a run)

2 Later Work
============

The plan of the later features (the (3,6) protograph, circulant sizes
through a QSN shifter, a second row processor, early stopping and
puncturing) was reviewed the same way before any of them was built. The
table gives each finding with its fix. A finding whose feature is not yet
built names the feature that will carry its covering tests. Rows L4
(revised), L6 and L8 cover puncturing, and L8 early stopping as well.

.. list-table:: Review findings of the later work
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Two row processors, W = 4, a commit at cycle 15+C of slot g with C
       up to A+3. The newest row block issues at A + ⌊(W−1)/R⌋ = A+1 of
       slot g+1, before the commit, and reads the previous position of the
       bank or unwritten flops after reset.
     - high
     - The commit moves to a fixed cycle of slot g+1 (cycle C−1, which is
       the release 1.0 cycle at P = 16), and it must precede
       A + ⌊(W−1)/R⌋ for every W and R.
     - the commit at cycle C−1 of slot g+1 for every P (built with the
       circulant sizes), the design assertion a_read_after_commit of each
       row processor in the decoder core, which every top-level run
       checks, and t_r_pairs at R = 2, W = 4 and 5, bit-exact with
       back-to-back frames on both variants (``make test``)
   * - L2
     - Z = 128, P = 8, W = 8, I = 1. The commit at cycle 17 of slot g
       takes beat 0 of position g+2 from the reused staging buffer, and
       row block g issues at cycle 15, before the commit.
     - high
     - The same fixed commit cycle in slot g+1 as L1, with A and X below
       the smallest P of 8. The exit capture moved from cycle 5 to 4, the
       first cycle at which the target is final, so that the counts of a
       position are ready for its first beat at P = 8.
     - t_z_target at Z = M/2 and M/4, W = 8, I = 1, P = 8, bit-exact with
       back-to-back frames, and its slot-drop run over 64 frames at
       Z = M/2 (``make test``)
   * - L3
     - Z = 192, P = 16. Parity beats start at cycle 6, while the eight
       steps of one rotator end at cycle 8. Z = 128 at any P is late the
       same way, and at Z = 64 even a second rotator is.
     - high
     - The encoder computes the parity of every position, at every Z, in
       the slot before it is sent, with its information cutoff one slot
       earlier.
     - lb_z_sweep, loopback with H·c = 0 of every frame at each Z, at
       P = 16 and at the smallest fitting P, and lb_cutoff at the new
       cutoff (``make test``)
   * - L4 (revised)
     - Z = 256, masks that puncture four parity beats of every phase, with
       tail positions never punctured (the first fix of this row, for
       PM[3] = 0xFF leaving position 63 of L = 64 without a beat or TLAST).
       Tails still send beats 8 to 15 at cycles 8 to 15, so P must stay at
       16 or more, puncturing raises no information rate, and no punctured
       set at P = 8 can be built.
     - high
     - Tails are punctured with the mask of their phase, and the sent
       parity beats of every position follow back to back from cycle 2Q.
       APPLY refuses a mask that punctures every parity beat of its phase
       (PUNCT_ALL), so TLAST stays on the last sent beat of position L−1
       (Specification 4, 9.2 and 13.2).
     - t_pm_one_beat (one parity beat sent in every phase, at Z = M and a
       smaller Z, frames of L = 16 to 19 back to back so that L−1 falls in
       every phase, every beat, TUSER and TLAST against the model and all
       70 positions at exact latency), t_pm_refusals (PUNCT_ALL at Z = M,
       and at Z = M/2 by the mask bits below 2Q alone), t_pm_cadence
       (TLAST early, missing and late on the punctured cadence), the exit
       and encoder unit testbenches (one parity beat sent in every phase,
       every phase at L−1 in the encoder's), the model self-test (the beat
       map of a tail of phase 3 and PUNCT_ALL in each phase), and
       t_pm_family (member 4 at Z = M and P = 12 and at Z = 3M/4 and P = 9,
       frames back to back at exact latency) (``make test``)
   * - L5
     - A transmitter with one row processor leaves W_MAX + 3 = 11 empty
       slots before a change of P, while a receiver with two row
       processors at W = 16 is idle only 19 slots after the last position,
       so it drops the frame.
     - medium
     - The empty slots are a constant of the specification, 19
       (2·8 + 3), in every build and after reset too.
     - lb_record and lb_replay: the coded stream of a one-processor
       encoder across a change of P is replayed into a two-processor
       decoder at W = 16, with no frame dropped and every frame
       bit-exact, and a copy with two empty slots removed must drop its
       frame (``make test``)
   * - L6
     - Variant A, Z = 256, every mask 0xFE, W = 8, I = 1, P = 9, L = 64.
       The set passes P ≥ 2Q + n_max, but tail position 63 sends its four
       hard-decision beats at cycles 8 to 11, so three of them fall on
       cycles 0 to 2 of the next slot, where position 0 of the next frame
       is sent, and TLAST lands inside that position.
     - high
     - A set fits only when P ≥ 3Q as well (Specification 2, 9.2 and
       13.2).
     - t_pm_refusals (FIT_BEATS at P = 3Q−1 with two parity beats sent a
       phase at Z = M and with one at Z = 3M/4, then three frames back to
       back at P = 3Q with tails, at exact latency), t_pm_codec_p3q on
       variant A (back-to-back frames at P = 3Q for Q = 4 and Q = 3 looped
       through the decoder, every hard-decision beat of the tails and TLAST
       against the model and every frame compared bit by bit), the register
       file unit testbench (every mask 0xFE at Z = M refused at P = 11 and
       accepted at P = 12, on both variants), and the model self-test (the
       3Q term at P = 11 and 12) (``make test``)
   * - L7
     - A check with min1 = 0, min2 = 3 and idx = e0 reads λ(e0) = +1 with
       r_old = +3 and λ(e1) = +1 with r_old = 0, the rest +20. Every read
       sign is 0, so a flag of read signs alone calls the pass clean, but
       the update writes λ'(e0) = −2, and the pass that would repair the
       check is skipped.
     - medium
     - The changed flag of a visit is raised when its write-back changes a
       hard decision or writes a posterior of 0, and a visit with the
       changed flag raised disturbs even when its reads were satisfied.
       Its row block and the neighbours lose their settled bits when its
       flags are known, F = 6 cycles after its issue (Specification 12.1
       and 12.2).
     - t_es_flip on both variants (a visit whose reads were satisfied while
       its write-back flipped a decision, after which the neighbours run
       again, every beat and CNT_SKIP against the model), the model
       self-test on the engine case of this row and on the settled bits,
       the write-back unit testbench on the same case, and the cover point
       of a bit lost to a changed flag (``make test``, ``make coverage``)
   * - L8
     - ES = 1 on the all-zero codeword. A bit that gains no information
       stays at 0 and is decided 0, so it reads as correct and its checks
       as satisfied, and the error rate and skipped fraction describe no
       real traffic. A punctured bit does the same: at Z = 256 with every
       mask 0xFE, a punctured bit whose checks each hold another punctured
       bit receives only zero messages and stays at 0.
     - medium
     - A posterior of exactly 0 makes the read flag of its visit
       unsatisfied, so the row block and its neighbours lose their settled
       bits. A punctured bit enters as 0, so its row blocks read
       unsatisfied until it has a decision (Specification 12.1 and 13.3).
       The studies of early stopping and of punctured codes run on random
       information encoded by the reference encoder.
     - t_es_zero on both variants (codewords of random information with a
       channel value of 0, whose reading row blocks and their neighbours
       run again), t_pm_es (punctured frames with ES = 1, every issue, skip
       and CNT_SKIP against the model), the model self-test (an erased beat
       at W = 16, every skip and refusal against hand-worked values, and a
       punctured frame decoded as one whose punctured channel values are
       0), the row processor unit testbench, and the early-stopping and
       punctured rows of the error-rate study (Deming-LDPC Error-Rate
       Study, section 3) (``make test``, ``make ber``)
   * - L9
     - Early stopping by whole passes of a slot. A pass is known clean only
       F cycles after its last issue, so at the reset set (S = 5, N = 4)
       no pass is known before the last one ends, and nothing is skipped.
       With more passes a single unsettled row block anywhere in the
       window keeps every other one running.
     - high
     - Every row block of the window holds a settled bit, gained by a
       visit that does not disturb and lost when it or a neighbour
       disturbs, and an issue is skipped on its own bit (Specification
       12.2 and 12.3).
     - t_es_clean on both variants (noise-free frames at the reset
       set, 13 of 16 issues of each inner row block skipped, every skip
       and CNT_SKIP against the model), the model self-test (skip counts of
       every row block worked out from the rules), and the skipped
       fractions of the error-rate study (``make test``, ``make ber``)
   * - L10
     - A neighbour's visit whose write-back is already in the store but
       whose flags are not yet known. A settled row block that reads that
       store is skipped, and a decision the neighbour just changed in its
       checks is missed. The pair partner, issued in the same step one
       slot earlier, is the usual case.
     - high
     - An issue is not skipped while a neighbour has a visit issued between
       F and D cycles before it (the pending term of Specification 12.3),
       whether or not that neighbour is still in the window.
     - t_es_pending on both variants (the pass-1 issue of the row block beside
       the newest, refused and run, every skip against the model), and the
       model self-test (one refusal for each row block at the reset set,
       at the cycle worked out by hand)
   * - L11
     - Passes closer than F (W = 8, I = 3, P = 16, S = 5). Every visit
       of a row block is in flight when the flags of the one before it are
       known, so a gain that waits for no visit in flight never comes and
       nothing settles.
     - medium
     - A later visit of the same row block that is still in flight does
       not prevent the gain. If it disturbs, rule 1 clears the bit when
       its flags are known (Specification 12.2).
     - t_es_clean on both variants (a skip count above zero at W = 8,
       I = 3, P = 16), and the model self-test (the gain of the first row block
       and its four skips in its first three slots, worked out by hand)
   * - L12
     - Flags of the row block at window index 0 issued late in a slot are
       known after the window slides. Kept by window place, they land on
       the row block that has just entered, which then skips its first
       visit.
     - medium
     - Flags known when their row block is no longer in the window are
       dropped. They set and clear nothing, and a first visit always runs
       (Specification 12.2).
     - t_es_entering on both variants (W = 16 with I = 1, P = 8 and with I = 2,
       P = 16, behind a frame of ES = 0 whose oldest row block visits in
       the last cycles of each slot), and the model self-test (the dropped
       flags and the first visit of the entering row block)
   * - L13
     - Waking only on changed hard decisions. A row block whose checks
       stay unsatisfied while its update moves only magnitudes changes no
       sign, so its neighbours keep their bits, and the unsatisfied region
       is frozen with its errors.
     - medium
     - A visit disturbs when its read flag is unsatisfied, even with no
       sign changed, and a write-back of a posterior of exactly 0 raises
       the changed flag (Specification 12.1).
     - t_es_wake on both variants (a wrong channel sign whose reading row
       blocks and neighbours run again), and the model self-test (an
       unsatisfied read without a sign change, and a zero write with no
       sign change, on the engine and on the settled bits)

