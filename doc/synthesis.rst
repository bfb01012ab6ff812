==========================================
Deming-LDPC Synthesis Results
==========================================

.. Ruled banner: synthesis.rst : gate counts, timing and memory check

1 Flow
======

Both shipped tops, variant B (``dmg_rx_top``) and variant A
(``dmg_codec_top``), are synthesized from their file lists with the macro
``DMG_M`` set to the circulant size. The netlist is built for IHP
SG13G2 at the slow corner (1.08 V, 125 °C), and only the standard cells of
that library are linked. Wire loads come from the technology and cell LEF,
so no wire-load model is used. Registers keep the polarity of the RTL, so
an equivalence check can pair them. The cells that the layout platform
bars (``sg13g2_dfrbp_2``, the clock gates and the bus holder) are not used.

``make synth`` runs the synthesis script in ``tools/`` at M = 256 for each
top and writes the netlist and the reports into ``build/synth/rx-m256/``
and ``build/synth/codec-m256/``. ``make synth SYNTH_M=32`` does the same at
M = 32. A run fails when it infers a memory or links a macro (section 5),
when a report names no register, when the layout estimate misses the
clock, or when its log holds a warning.

2 Constraints
=============

One constraint file (``syn/dmg.sdc``) serves every size and both tops. Its
values are listed below.

=========================== ================= ==========================================
Constraint                  Value             Applies to
=========================== ================= ==========================================
clock period                10.417 ns         ``clk``, 96 MHz
clock uncertainty, setup    0.25 ns           jitter and the skew of the unbuilt tree
clock uncertainty, hold     0.10 ns           as above
input delay, max            3.125 ns          every input but ``clk``, 30 % of the period
input delay, min            0.521 ns          every input but ``clk``, 5 % of the period
output delay, max           3.125 ns          every output, 30 % of the period
output delay, min           0.0 ns            every output
driving cell                ``sg13g2_buf_2``  every input but ``clk``
output load                 10 fF             every output
``rst_n``                   false path        until the reset tree is built
=========================== ================= ==========================================

Before placement only data pins are timed, because the reset is unbuffered
until then. The cut also covers the reset term of ``s_info_tready``. A
layout run sets the environment variable ``DMG_RESET_TIMED`` to 1 once the
reset tree is built, and every path from ``rst_n`` is timed from then on.

Synthesis times setup only. The minimum delays are kept for layout, where
hold is timed.

3 Results at M = 256
====================

3.1 Summary
-----------

The figures below were measured by ``make synth`` on the sources of release
1.2. Two timing figures are given. The layout estimate adds the wires of a
rough placement, the clock tree, the buffers at the ports and the repair of
large fan-out nets, and the run is judged by it. The static figure times
the netlist with ideal clocks and wire loads by fan-out alone, before any
repair, so it is pessimistic where a net drives many pins.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           2,260,272                                   2,220,948
flops                           199,089                                     196,058
area                            29.03 mm²                                   28.56 mm²
worst setup slack, estimate     +0.23 ns, clock met                         +0.09 ns, clock met
worst path, estimate            code table ``issue_q`` to row-processor     encoder ``wrap`` to ``s_info_tready``
                                ``load_post`` (forward QSN)
worst setup slack, static       +0.71 ns (total 0 ns)                       +0.11 ns (total 0 ns)
worst path, static              exit ``corr_group_q`` to ``counts_q``       encoder ``wrap`` to input ``match_cont_q``
inferred memories               0                                           0
memory or macro cells           0                                           0
run time                        611 s CPU                                   757 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 256 by the layout estimate, and neither has
a negative endpoint by the static figure. Each top has about 0.44 million
cells more than in release 1.1. The release replaced every barrel shifter
with a QSN network of two shift networks and a merge (the 16 of the row
processor, the 8 exit rotations and the encoder's rotator) and added the
registered amounts below, and no per-unit cell count was taken.
Every select that reaches a whole bank of the window LLR store is
registered one-hot, one copy per column and run of 16 lanes, one stage
ahead of its use, as in release 1.1.

Every QSN rotation takes its amounts, the shift and Z minus the shift,
from registers. The code table registers the forward amounts of every edge
with the issue, the row processor registers the inverse amounts in its sort
step, and the exit unit registers the amounts of its eight rotations at the
capture. Without them the subtraction of the shift from Z led the rotation,
and the first runs of this release missed the clock by 0.44 ns (variant B,
in the exit syndrome) and had endpoints at −0.04 ns by the static figure
(forward rotation). The exit capture moved from cycle 5 to cycle 4 of the
slot, the first cycle at which the target is final, and the counts of a
position are read from its buffer in the cycles of its beats, so that they
are ready for its first beat at P = 8 (Deming-LDPC Codec Specification,
section 5.1).

Runs on intermediate sources of release 1.0 moved the estimate of the same
nets by up to 0.5 ns, so the margins of 0.23 ns and 0.09 ns are small
(known issue K7).

3.2 Row pipeline
----------------

The row pipeline takes D = 5 cycles from the issue read to the write-back
that the next read sees. The forward rotation runs in the issue cycle, the
load step subtracts the old message and clips the magnitude, the sort step
ranks the eight magnitudes with all-pairs compares and works out the
inverse amounts, and the update step forms the messages, the deltas and the
inverse rotation. The worst static slack into each stage is listed below.

====================== ================================== ==================================== =========== ===========
Stage                  Start (variant B)                  End                                  Variant B   Variant A
====================== ================================== ==================================== =========== ===========
issue read, rotation   code table ``issue_q``             row-processor ``load_post``          +2.42 ns    +1.00 ns
load step              row-processor ``load_first``       check-unit ``sort_q``                +1.68 ns    +0.98 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +3.30 ns    +2.61 ns
update, inverse shift  check-unit ``update_first``        row-processor ``result_delta``       +1.88 ns    +1.49 ns
write-back             row-processor ``result_hot``       LLR bank flops (``column_q``)        +2.20 ns    +2.48 ns
====================== ================================== ==================================== =========== ===========

3.3 Other units
---------------

The worst static slack into the registers of each other unit, and to the
outputs, is listed below for both tops.

=============== ====================================== ========================================== =========== ===========
Unit            Start (variant B / variant A)          End                                        Variant B   Variant A
=============== ====================================== ========================================== =========== ===========
encoder         encoder ``wrap``                       encoder input ``match_cont_q``             none        +0.11 ns
register file   ``shadow_q`` / encoder ``wrap``        ``shadow_code`` / events ``irq_q``         +1.45 ns    +0.36 ns
code table      sequencer ``issue_q`` / encoder        ``issue_q`` / encoder ``newest_q``         +1.48 ns    +1.83 ns
                ``wrap``
exit            exit ``corr_group_q`` /                ``counts_q``                               +0.71 ns    +0.52 ns
                ``syndrome_q``
outputs         APB ``table_index_q`` / encoder        ``apb_prdata`` / ``s_info_tready``         +2.79 ns    +1.95 ns
                ``wrap``
sequencer       sequencer ``index_q`` /                sequencer ``issue_q``                      +2.61 ns    +2.43 ns
                ``window_w_q``
slotter         code table ``applied_q`` / slotter     stage data ``data_q``                      +3.20 ns    +3.26 ns
                ``first_q``
message store   row processor ``result_valid``         entry flops (``state_q``)                  +6.66 ns    +6.61 ns
=============== ====================================== ========================================== =========== ===========

The paths of variant A with the least static slack start in the encoder's
slot wrap, which decides the cutoff two slots ahead and fans out to the
information input, the code table's encoder context and the interrupt.

4 Results at M = 32
===================

The reduced size used for layout was synthesized by ``make pnr`` (the
synthesis of ``make synth SYNTH_M=32``) on the sources of release 1.2. Its
figures are listed below.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           248,865                                     246,022
flops                           26,752                                      27,177
area                            3.38 mm²                                    3.37 mm²
worst setup slack, estimate     +0.03 ns, clock met                         +0.19 ns, clock met
worst path, estimate            code table ``issue_q`` to row-processor     code table ``issue_q`` to row-processor
                                ``load_post`` (forward QSN)                 ``load_post`` (forward QSN)
worst setup slack, static       −0.54 ns (total −25.6 ns, 119 endpoints)    +0.89 ns (total 0 ns)
inferred memories               0                                           0
run time                        64 s CPU                                    61 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 32 by the layout estimate and infer no
memory. Variant B has negative endpoints by the static figure at this
size, all on the forward rotation from the registered amounts of the code
table, whose single copy drives every lane before the buffers of layout
exist. The routed layout of the same netlist meets setup with +2.175 ns at
the slow corner (Deming-LDPC Layout Results, section 4), and at M = 256 the
same stage has +2.42 ns by the static figure.

5 Memory Check
==============

The stores must be flops with a write enable per bank or entry and explicit
read multiplexers (Deming-LDPC Codec Specification, section 6.5). Every
array that synthesis takes for a memory is listed in ``memories.rpt``, and
every cell of the netlist is checked for the memory and macro flags of its
library. The run fails on any entry of either list and writes both to
``memory_check.txt``. Neither top infers a memory at M = 256 or 32, and
neither netlist holds a memory or macro cell. The encoder's information
buffer is built from registers with a write enable per entry, as the
stores are.

6 Not Run
=========

Synthesis times setup only, at the slow corner. Hold, the fast corner and
the equivalence check of the routed netlist against the RTL are run by
``make pnr`` and ``make eqcheck`` at M = 32 only (Deming-LDPC Layout
Results). No layout was made at M = 256, so the figures of section 3 are
estimates before the reset and clock trees are built.
