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
   * - K1
     - Variant A (``dmg_codec_top``, the streaming encoder and the
       hard-decision top) is not built.
     - The rules are fixed in the Codec Specification, section 11, and its
       cases are planned in the test plan, section 4. The exit unit already
       builds the hard-decision format, and the reference model does not
       yet model the encoder.
     - none
   * - K2
     - The BER target is missed at the reset set.
     - At W = 6, I = 2, P = 16 and the RTL's D = 5, the windowed decoder
       reaches a BER of 1e-4 0.74 dB after the flooding sum-product decoder,
       against the required 0.5 dB. D = 4 gives 0.59 dB, and W = 8 at the
       same P meets the target with 0.22 dB.
     - ``make ber``
   * - K3
     - ``make synth`` at M = 256 misses 96 MHz.
     - After two attempts the layout estimate misses 10.42 ns by 0.87 ns
       (static −1.03 ns) on one control path: a start of frame that
       realigns an idle grid reaches the sequencer's first issue in the
       same clock. Every row-pipeline stage meets. The fix is to take the
       realign decision from the line port one clock earlier.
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
     - The write-back bank select has 0.02 ns of static slack at M = 256.
     - Its buffer tree drives 4,096 multiplexers per column. A registered
       one-hot select with copies per column is the planned fix if layout
       misses there. The exit capture select is a similar watch item.
     - ``make synth``
   * - K8
     - After an encoder reset, a far decoder that runs frames longer than 64
       positions or slots longer than 16 cycles can still be inside its old
       frame when the encoder's first frame arrives, and drops it.
     - The empty-slot rule after reset counts L + W_MAX + 3 slots of the
       reset set (Codec Specification 11.4, design review E2).
     - by reasoning
   * - K9
     - The first encoder frame after a reset is coded with the reset set
       when the information source sends before software restores its set.
     - The set is bound by a frame's first information beat (Codec
       Specification 8.4, design review E3).
     - by reasoning
