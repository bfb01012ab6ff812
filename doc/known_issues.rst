==========================================
Deming-LDPC Known Issues
==========================================

.. Ruled banner: known_issues.rst : open features, missed targets and weaknesses

1 List
======

Each line below is a feature not yet built, a target that is missed, a
failing test or a weakness found by a probe, with its reason. A release has
every feature and no known data corruption or hang.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 4 30 46 20

   * - Id
     - Issue
     - Reason and figure
     - Measured by
   * - K2
     - The BER target is missed at W = 6, I = 2, P = 16, the setting of the
       slot-drop target. It is met at the reset set.
     - At the reset set (W = 8, I = 2, P = 16) and the RTL's D = 5, the
       windowed decoder reaches a BER of 1e-4 0.22 dB after the flooding
       sum-product decoder, against the required 0.5 dB. At W = 6 and I = 2
       the gap is 0.75 dB, a measured miss of that setting, and W = 7 gives
       0.33 dB. Every crossing rests on at least 10 failed frames at each of
       the two points around it.
     - ``make ber``
   * - K3
     - ``make synth`` misses 96 MHz for variant A at M = 256.
     - After two attempts on the encoder, the layout estimate of the final
       sources misses 10.42 ns by 0.95 ns (static −1.31 ns) inside the
       encoder's information input, where the input state fans out through
       a buffer chain to the place registers of the 8-beat buffer. An earlier
       run, before the sequencer's copies of W, had the encoder input at
       +0.10 ns and missed by 0.55 ns on the sequencer's read of the applied
       W, so the estimate moves by about 0.5 ns between runs. The memory
       check passes. Variant B meets at M = 256 and 32 (Deming-LDPC
       Synthesis Results, sections 3 and 4).
     - ``make synth``
   * - K4
     - Layout (``make pnr``), the equivalence check of the routed netlist and
       the gate-level test are not built.
     - Release steps, not yet reached.
     - none
   * - K6
     - The shipped T = 3 table has girth 8 at M = 256 and 32, and girth 6 at
       M = 8. No girth-10 table was found by the search.
     - The requirement is girth 8 or more at M = 256.
     - ``dv/scripts/dmg_girth.py --shipped``
   * - K7
     - Variant B meets 96 MHz at M = 256 with 0.15 ns to spare by the layout
       estimate, which layout has yet to confirm.
     - The worst path by the estimate runs from the check unit's update
       index to the row processor's deltas. By the static figure, taken
       before the repair of large fan-outs, the counter adders of the
       register file (−0.25 ns) and the slotter's tail flag (−0.22 ns) miss.
       Runs on intermediate sources moved the estimate by up to 0.5 ns, and
       one met by 0.40 ns.
     - ``make synth``
   * - K8
     - After an encoder reset, a far decoder that runs frames longer than 64
       positions or slots longer than 16 cycles can still be inside its old
       frame when the encoder's first frame arrives, and drops it.
     - The empty-slot rule after reset counts L + W_MAX + 3 slots of the
       reset set (Codec Specification 11.4, design review E2). Neither data
       corruption nor a hang: the early start of frame is a cadence error,
       counted and raised on ``irq`` and flagged on the position it falls in
       (Codec Specification 9.1), and the far decoder takes the next start of
       frame that finds it idle.
     - by reasoning
   * - K9
     - The first encoder frame after a reset is coded with the reset set
       when the information source sends before software restores its set.
     - The set is bound by a frame's first information beat (Codec
       Specification 8.4, design review E3), and the specification states
       the order software must keep, so this is a rule of use, not a fault of
       the block. The frame is a codeword of the reset set and ENC_ACTIVE
       shows that set. A far decoder on another set decodes it with the
       wrong table, and nothing at the far end marks that frame, so
       software that breaks the rule can lose one frame silently. No state
       hangs.
     - ``make test`` (t_codec_reset)
   * - K11
     - The loopback run on the 5.0 dB case compares no hard decision with
       the information sent.
     - At M = 32 every frame of that run holds channel values of the wrong
       sign, and the bench compares bit for bit only where the channel
       holds none. The run is still compared beat for beat with the far
       model, and its coded frames pass the H check.
     - ``make test`` (lb_pauses, seed 36)
   * - K12
     - A far decoder with SYNC_SET cannot follow two encoder set changes
       that are closer together than the line delay.
     - The decoder holds one pending set, so a second APPLY_DEC replaces the
       first before the frame marked for it arrives, and that frame is
       decoded with the second set. The Interface, section 4.2, requires
       software to wait for IRQ_STATUS.DEC_TAKE before the next APPLY_DEC,
       so this is a rule of use, not a fault of the block. Found with
       lb_sync_set at a line delay of 1,500 cycles, which now waits for the
       take.
     - ``make test`` (lb_sync_set)
   * - K13
     - Looped frames sent through a noise case are not compared bit by bit
       with the information.
     - The hard-decision monitor only counts their wrong decisions, because
       decoding may fail at the Eb/N0 of the case. Their every output beat
       is still compared with the model, and frames looped at a constant
       magnitude are compared with the information.
     - ``make test``
   * - K14
     - The coded monitor takes each frame's start from the coded output.
     - A frame that starts late but on the grid moves its cutoffs with it,
       so the monitor alone checks only that the start is on the grid and
       after the least gap of the Codec Specification, section 11.4. The
       model comparison of every coded beat catches a late start.
     - ``make test``
   * - K15
     - ``make coverage`` does not fail when no build compiled a file of
       ``rtl/``.
     - The report lists every file, but a file without points in the merged
       data reads 0/0 like a file of wiring, and the 90 % target applies to
       the totals. The data of the variant B run ``t_tables`` alone reads
       0/0 for both encoder files and still passes the line and branch
       target at 95.0 % and 96.0 %, failing on the bins only. In the full
       run the files that read 0/0 are the two tops, the decoder core, the
       package and the shipped table.
     - ``dv/coverage/dmg_coverage.py`` on one run's data
   * - K16
     - The sequencer's copy of W, taken a clock after the applied set, is
       shown current by a simulation assertion and by reasoning, not by a
       proof.
     - W changes only at a start of frame that finds the decoder idle, and
       in the next clock the window is empty, the index is 1 and the exit
       capture is three cycles away (Codec Specification, sections 5.4 and
       8.3). ``a_window_copy_current`` checks this in every simulation. The
       formal proofs run with the copy in place, including the change from
       the reset W to W = 4, but they hold only their own properties and do
       not prove the RTL's concurrent assertions.
     - ``make test``, ``make formal``
