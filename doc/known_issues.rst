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
       sum-product decoder with one row processor and 0.32 dB with pair
       issue (R = 2), against the required 0.5 dB. At W = 6 and I = 2 the
       gap is 0.75 dB with one row processor, a measured miss of that
       setting, and W = 7 gives 0.33 dB. W = 6 was not rerun under pair
       issue. Every crossing rests on at least 10 failed frames at each of
       the two points around it.
     - ``make ber``
   * - K6
     - The shipped T = 3 table has girth 8 at M = 256 and 32, and girth 6 at
       M = 8. No girth-10 table was found by the search.
     - The requirement is girth 8 or more at M = 256.
     - ``dv/scripts/dmg_girth.py --shipped``
   * - K7
     - Variant B of release 1.7 misses the static timing target at
       M = 256 by 0.046 ns at 13 write-back endpoints, after one attempt,
       the margins at that size are small, and no layout was made at that
       size.
     - ``make synth VARIANTS=rx`` on the sources of release 1.7 meets
       96 MHz by the layout estimate with 0.41 ns to spare, and every
       register-file endpoint that missed by up to 3.67 ns in release 1.6
       (commit ``d90a592``) now meets by 0.98 ns or more. By the static
       figure 13 endpoints miss, the worst by 0.046 ns (total −0.357 ns),
       all on one path of the write-back, from row processor 0's decoded
       select ``result_hot`` through the delta select and the saturating
       add into column 1 of the LLR store. The same path missed by
       0.033 ns in release 1.4 and met in release 1.6. Variant A of the
       same sources, with the same write-back, meets every static endpoint
       (worst +0.144 ns, write-back +0.266 ns) and the estimate by 0.25 ns.
       This was one attempt at variant B's figure. A second, which would
       change the write-back's RTL and so its proof, mutant rows and
       regression, was not made in the time of the release; the best
       figure is −0.046 ns. The static figure has no wire repair, and the
       layout estimate meets in both tops. Layout is made at M = 32 only
       (Deming-LDPC Layout Results, section 1).
     - ``make synth``, ``make pnr``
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
       software that breaks the rule can lose one frame silently. The same
       holds for J, which is part of the set (J = 4 after reset). No state
       hangs.
     - ``make test`` (t_codec_reset)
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
   * - K14
     - The coded monitor takes each frame's start from the coded output.
     - A frame that starts late but on the grid moves its cutoffs with it,
       so the monitor alone checks only that the start is on the grid and
       after the least gap of the Codec Specification, section 11.4. The
       model comparison of every coded beat catches a late start.
     - ``make test``
   * - K15
     - The three helper functions of the package ``dmg_pkg.sv`` are
       measured by no coverage figure.
     - Verilator 5.052 gives no coverage point to a function declared in a
       package, so ``make coverage`` exempts packages from its rule that a
       file of ``rtl/`` with logic must have points in the merged data. Every
       other file with logic has points and counts in the figures.
     - ``make coverage``
   * - K18
     - Two loopback checks depend on the random draw. ``t_codec_random``
       expects no decoded noisy frame unless ``+COMPARED`` asks for some,
       and ``lb_pauses`` on the 5.0 dB case needs only one frame compared.
     - The sets (I = 1 among them) and noise cases are drawn at random, and
       the draws differ between the simulator and Verilator. The floor was
       not raised from results. Every output beat is still compared with
       the model.
     - ``make test``
   * - K19
     - A far decoder of variant A has its UNSAT flags checked by the model
       alone.
     - Variant A shows no parity decisions, so the loopback bench cannot
       recompute the syndrome, and it compares UNSAT with the far model
       only. A variant B far decoder has its UNSAT flags checked against a
       syndrome that the bench recomputes.
     - ``make test``
   * - K20
     - A concurrent assertion that takes ``$past`` of a variable declared in
       a generate loop may be evaluated on the wrong copy of the loop under
       Verilator.
     - Verilator 5.052 was seen to take ``$past`` of such a variable from
       another copy of the loop, on a small case. The simulator of record is
       not affected, and ``make test`` runs every assertion there. The
       register file's assertions were rewritten to avoid the pattern, and
       a search of ``rtl/``, ``dv/`` and ``formal/`` found no other
       ``$past`` of a variable declared in a generate loop, so no assertion
       of this release is known to be affected.
     - by reasoning
   * - K21
     - Two timing rearrangements rest on simulation assertions, not on a
       proof: the code table's per-context lookup registers, loaded a clock
       after their context, and the slotter's step to the next slot, which
       assumes no beat is accepted in the last cycle of a slot. Since
       release 1.1 the lookup registers also hold the offsets that a row
       block of the frame's J joins, and the exit unit's syndrome query
       reads them too.
     - A context loads at a start of frame and its first issue comes a slot
       later, and P is at least 8. ``a_issue_tables_current``,
       ``a_issue_edges``, ``a_query_tables_current``, ``a_query_edges``,
       ``a_slot_end_no_accept`` and ``a_next_slot`` check
       both in every simulation, and every output is compared with the
       model. The formal proofs hold only their own properties and do not
       prove the RTL's concurrent assertions.
     - ``make test``
   * - K23
     - The BER target is missed at J = 3 with the reset set and the
       recommended (3,6) table, with one or two row processors. With two
       row processors the sets W = 16, I = 2 and W = 10, I = 3 meet it at
       P = 16, and the Codec Specification (section 3.1) recommends
       W = 16, I = 2 for J = 3 in such a build.
     - At W = 8, I = 2, P = 16, D = 5 and L = 64 the windowed decoder
       reaches a BER of 1e-4 at 2.16 dB with one row processor and at
       2.39 dB with pair issue (R = 2), and the flooding sum-product
       decoder on the same code at 1.56 dB, gaps of 0.60 and 0.82 dB
       against the required 0.5 dB. Of the sets run that fit P = 16 only
       with R = 2, at the RTL's β = 1, W = 16 with I = 2 reaches 1.67 dB
       (a gap of 0.11 dB) and W = 10 with I = 3 reaches 1.79 dB (0.23 dB),
       both meeting the target, while W = 8 with I = 3 misses it by
       0.02 dB (0.52 dB). The offsets β = 0 and 2 give 0.44 and 0.62 dB at
       W = 16, 0.50 and 0.75 dB at W = 10 and 0.62 and 1.02 dB at W = 8
       with I = 3, so β = 1 is best for every set. A rerun of the J = 3
       rows with noise seed 50503 (``dmg_ber.py --study --only-j 3 --seed
       50503``, not ``make ber``) gave gaps of 0.14, 0.30 and 0.55 dB for
       these three sets at β = 1, 0.66 and 0.86 dB for the reset set with
       one and two processors, and a reference of 1.53 dB. A build with one
       row processor fits none of these sets and keeps the miss. Three
       searched T = 3 tables of girth 12 or more at M = 256 were measured
       before at the reset set with one processor (``dmg_ber.py --only-j 3
       --j3-table``, not ``make ber``), with gaps of 0.64, 0.59 and
       0.71 dB. The best of them was within the spread of the method, so
       the recommended table was kept. The offset β and D are constants of
       the RTL, chosen for degree 8.
     - ``make ber``
   * - K24
     - Some checks of the (3,6) work rest on the model alone or on design
       assertions.
     - The output stream checker of the top-level bench does not know J,
       so it accepts two or three tail positions; the exact count is
       checked by the latency checker and the model. ``t_j_first_blocks``
       and ``t_j_llr`` compare data with the model only, besides
       CNT_UNSAT reading 0 on clean codewords. The loopback runs at
       constant magnitude check only UNSAT = 0. The UNSAT flags of a noisy
       (3,6) frame were checked against the bench's own syndrome in one
       run (``lb_pauses`` seed 73, far variant B). Since noise runs of
       ``lb_pauses`` are held to Z = M and W = 8, which decode at that
       noise, that run decodes every frame in the simulator, and no line
       checks a set UNSAT flag against the bench's syndrome there, while
       the model checks every flag. The exit unit's
       ``a_query_present`` cannot see J, and the code table's assertion of
       the same name checks the rule. Mutant rows 1, 50 and 54 are killed
       by design assertions while the bench's own checks pass. Row 54 lies
       in the code table's edge function, whose pinned flag only the
       assertions' reference reads. The exit query computes a pinned flag
       per edge that the syndrome does not read, and synthesis removes it.
     - ``make test``, ``make mutants``, by reading
   * - K25
     - The encoder proof leaves parts of the encoder to simulation.
     - The proof covers beat order, the coded grid and that no offset-3
       contribution enters a J = 3 frame, not the parity values, which
       the model and the H check cover in every variant A and loopback
       run. Its tracked beat counts its age in 5 bits, so its on-time rule
       holds for P up to 29, and the tasks run P = 16 and 20. In the
       tasks where J changes, W, P, L, I and T stay fixed and every frame
       takes a set.
     - ``make formal``
   * - K26
     - No table is given for a circulant size below M, and no error rate
       was measured there.
     - The shipped and the recommended (3,6) tables are for Z = M. The
       tests draw tables below Z or take the shipped tables modulo Z,
       with no girth claim, and the BER study runs at Z = M only.
     - by reading
   * - K27
     - Some checks of the circulant sizes rest on the model alone, on
       design assertions or on one Z per proof.
     - The masking of the check lanes at and above Z shows at no port, so
       the row-processor testbench reads the deltas inside the design. The
       QSN testbench checks lanes below Z with equal copies only. Mutant
       rows 55, 59, 60, 61, 66, 71, 73, 74 and 75 are killed by design
       assertions while the bench's own checks pass. The decoder proofs fix
       Z for each task, and only the encoder proof changes Z between frames.
       The slot-drop run at P = 8 sends clean codewords.
     - ``make test``, ``make mutants``, ``make formal``
   * - K28
     - The order of the two write-backs of a pair shows in a random frame
       only where an intermediate sum saturates.
     - sat(sat(λ + δ0) + δ1) differs from the other order only when λ + δ0
       or λ + δ1 passes a rail and the deltas have opposite signs. A model
       with the order reversed still matched the NumPy port and the frames
       of the random runs. The order is checked by the model's self-test
       on staged rails, by the write-back unit testbench, which compares
       every bank with its own reference, and by t_r_rails, whose saturated
       frames reach both rails (every beat against the model). The formal
       write-back proof drops data values and does not check it.
     - ``make test``
   * - K29
     - One branch of the slotter, the setting of the claim of a pending
       set, has no hit in the coverage figure of ``make coverage``. The
       floor arms of the write-back's saturating adds and the encoder-input
       branch listed here in release 1.6 are hit in release 1.7.
     - The arms of the saturating adds that end in a ``return`` were
       unhit because Verilator 5.052 compiles no coverage increment for an
       arm that returns early (Deming-LDPC Coverage Results, section 3.1).
       The adds were written with one exit, equal on all 4,227,072
       operand cases, and every arm is now hit. The ``else`` of the
       late-beat test of ``dmg_enc_input.sv`` is hit by the cutoff-cycle
       case that ``t_codec_tlast`` now holds (seed 36, a selected run).
       ``make coverage`` of ``.ci/run`` on commit ``6981e54`` gave line
       100.0 % (503 of 503) and branch 99.8 % (513 of 514), and the one
       missed point is ``dmg_slotter.sv`` line 418, the branch that sets
       the claim when a marked start of frame is dropped under SYNC_SET.
       The runs that drop such a frame (``t_sync_claim`` and the
       ``lb_sync_set`` lines with ``+CUT=1``) came with this release and
       are in ``make test`` but not in ``dv/coverage/selected.list``,
       which was not generated again. That these runs reach the branch is
       reasoned from their checks, which need the claimed set, and was not
       read from coverage data.
     - ``make coverage``
   * - K30
     - The two-core time of ``.ci/run`` of release 1.7 is measured on this
       machine only, and how much of its fall from release 1.6 the cuts
       made is not known.
     - On two cores (``taskset -c 0,1``, fresh clone of commit
       ``6981e54``, empty HOME, nothing else running) ``.ci/run`` passed
       every check in 2,630 s (43.8 minutes), against 5,772 s for release
       1.6. The job seconds of each check are in the Deming-LDPC Test
       Plan, section 8.6. The coverage and lint checks, which were not
       cut, took 0.48 and 0.64 of their job seconds of release 1.6, about
       as the regression did, so this machine is faster than the one that
       measured release 1.6, and the share of the cuts of section 8.3
       cannot be read from the two runs. Scaled by those ratios, the run
       would take about 91 and 68 minutes on the machine of release 1.6.
       The release 1.6 eight-core run took 1,716 s, and that of release
       1.7 (fresh clone of commit ``8c2baaa``, empty HOME, nothing else
       running) 784 s.
     - ``env -i PATH="$PATH" HOME="$(mktemp -d)" TERM=dumb CI=true taskset
       -c 0,1 ./.ci/run``
   * - K31
     - The early-stopping and puncturing rows of the error-rate study ran
       with fewer frames than the study's other rows, and some points hold
       fewer failed frames than the study asks for.
     - Each point of the three early-stopping rows stopped at 1,024
       frames instead of 4,096. The crossings are 2.19 dB at the reset
       set (0.33 dB from the sum-product decoder, 2.3 % of issues skipped
       at 1e-4 and 4.3 % 1 dB above), 1.76 dB at W = 16, I = 2, J = 4
       (−0.11 dB, 16.1 % and 29.3 %) and 1.69 dB at J = 3 (0.13 dB,
       9.3 % and 25.9 %). The W = 16, J = 4 points around the crossing
       hold 13 and 3 failed frames, fewer than 20, so that gap is less
       certain than the others. The counts of the study's section 2.4 were
       not generated again. The punctured rows of the study's section 3
       also stopped at 1,024 frames a point, and 13 points near their
       crossings (the sum-product and W = 16 rows, member 0 above all)
       hold fewer than 20 failed frames. Puncturing was measured at J = 4,
       Z = M and R = 2 only, without early stopping.
     - ``make ber``
   * - K33
     - Parts of early stopping rest on simulation or on proofs with a
       fixed window.
     - The settle proof (Codec Specification, section 12) is complete by
       k-induction at depth 3 at R = 1 and R = 2. Its harness fixes W = 4
       and P = 8, numbers row blocks modulo 16 and leaves out realigns. The
       decoder proofs take the visit flags as free inputs and assume that
       a first visit is never skipped, which the settle proof shows, so
       they prove exit order and exactly-once write-back under any skips
       but not that the read and changed flags are right. The flags are
       checked against the model, the NumPy port and the write-back unit
       testbench in simulation. The top-level case of review row L7 is
       found by a seeded search of the model rather than built by hand,
       and the clear of every bit by a reconfiguration drop is checked by
       the control unit testbench and the model self-test, not by a
       top-level test.
     - ``make formal``, ``make test``

   * - K34
     - Parts of puncturing rest on the model, on boundary cases or on
       proofs of beat counts alone.
     - The proofs at M = 8 run with the masks free and check the cycles
       and counts of the punctured beats and TLAST, but not which parity
       beat fills a cycle, the zero entry of a punctured LLR or the
       corrected-bit count, which the model, the exit and encoder unit
       testbenches and the top-level runs check. Masks stay fixed over a
       trace in the proof tasks that switch neither J nor Z. The far
       variant B decoder's UNSAT flag of a punctured frame in loopback is
       checked by the far model only, because the punctured decisions are
       never sent. t_pm_es compares every skip of its punctured frames
       with the model, but the smallest skip count that it asks for comes
       from the unpunctured frames at its end, because no exact skip plan
       is written for punctured frames. The loopback record and replay runs
       carry no masks. The gate-level runs hold one punctured run, of
       variant B (t_pm_family): a punctured frame of the variant A
       testbench needs the parity probe for its H check, and a netlist has
       no parity register to probe, so t_pm_codec_p3q fails there and is not
       in the gate-level list. The NumPy port's posterior check reads no masks
       from a dump, so no punctured set is in the cross-check of the
       model.
     - ``make formal``, ``make test``
   * - K35
     - Two output ports are not driven straight from a flop:
       ``apb_prdata`` of both variants and ``s_info_tready`` of variant A.
     - ``apb_prdata`` is the OR of the readable values, each gated by the
       select that the setup phase registers, and ``s_info_tready`` is the
       ready term of the encoder input, formed from its state and from the
       encoder's cut and frame-start terms and gated by ``rst_n``.
       ``apb_pready`` is tied to 1. Every other output port of both tops
       comes from a flop, the UNSAT bit of the decoder's TUSER from release
       1.7 on. A registered read value with the read timing of the
       Deming-LDPC Interface, section 3.3, needs the next value of every
       readable register in the setup phase, and a wait state would change
       the access timing that software and the model rely on. A registered
       TREADY needs the encoder's cut a clock early. Neither was built in
       release 1.7. Both ports are compared with the model in every run,
       and their paths are timed by synthesis and layout.
     - port audit of the RTL, ``make synth``
   * - K37
     - t_random with ``+PMRANDOM=1`` fails a run whose draw holds no
       punctured set.
     - Each drawn set keeps every mask 0 with a chance of about 3 in 10, so
       a run of four sets draws none with a chance of about 0.8 %. The
       check rests on the draw, and the mask draw, unlike the draw of ES,
       holds no set of a run to a punctured one. The regression's lines
       pass, and a change of seed, simulator or draw order can make one
       fail without a fault of the design.
     - by reasoning, ``make test``
