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
1.1, twice for each top: before and after the code table's issue and query
lookups were merged into one function. Both runs of a top gave the same
cells, area and slacks. Two timing figures are given. The layout estimate
adds the wires of a rough placement, the clock tree, the buffers at the
ports and the repair of large fan-out nets, and the run is judged by it.
The static figure times the netlist with ideal clocks and wire loads by
fan-out alone, before any repair, so it is pessimistic where a net drives
many pins.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           1,821,696                                   1,777,631
flops                           191,312                                     187,612
area                            24.99 mm²                                   24.29 mm²
worst setup slack, estimate     +0.43 ns, clock met                         +0.68 ns, clock met
worst path, estimate            row-processor ``result_hot`` to LLR bank    check-unit ``update_idx`` to
                                flops (``column_q``)                        row-processor ``result_delta``
worst setup slack, static       +1.25 ns (total 0 ns)                       +1.17 ns (total 0 ns)
worst path, static              check-unit ``update_state`` to              encoder input ``last_cut_q`` to
                                row-processor ``result_delta``              ``count_q``
inferred memories               0                                           0
memory or macro cells           0                                           0
run time, each run              414 s and 423 s CPU                         403 s and 420 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 256 by the layout estimate, and neither has
a negative endpoint by the static figure. Every select that reaches a
whole bank of the window LLR store is registered one-hot, one copy per
column and run of 16 lanes, one stage ahead of its use: the issue read
select in the code table, the write-back select in the row processor, the
commit bank in the slotter and the exit capture bank in the sequencer. The
exit unit decodes the bank of its channel signs and copies its buffer index
and tail flag the same way. The slotter takes the realign of an idle grid
from the line port a clock early and steps the next slot from registers,
the sequencer reads W, W−1 and S−1 from its own copies and selects between
its slot-start and hold issues last, and the code table rearranges each
context into per-row shift, present-offset and tail registers a clock after
it loads. The encoder's information input holds an accepted beat in a
register stage with a registered one-hot slot select before the buffer
write, and compares the input position with every cut ahead of time. Each
event counter adds its low 12 bits in the clock of the increment and takes
the carry into its high part a clock later, and a read in between sees the
high part plus one from a register of its own. D, the capture cycle and
every cycle at the ports are unchanged.

J adds no compare to a timed path of release 1.0. The slotter holds the
first tail position L−J+1 of its frame, the code table folds J into its
per-context registers, and the encoder and its information input hold the
last information position L−J in registers. The static slack of variant A
grew from +0.31 ns in release 1.0 to +1.17 ns, because the encoder's tail
decision is now one compare of two registers.

Runs on intermediate sources of release 1.0 moved the estimate of the same
nets by up to 0.5 ns, so margins of 0.43 ns and 0.68 ns are still small.

3.2 Row pipeline
----------------

The row pipeline takes D = 5 cycles from the issue read to the write-back
that the next read sees. The forward rotation runs in the issue cycle, the
load step subtracts the old message and clips the magnitude, the sort step
ranks the eight magnitudes with all-pairs compares, and the update step
forms the messages, the deltas and the inverse rotation. The worst static
slack into each stage is listed below.

====================== ================================== ==================================== =========== ===========
Stage                  Start (variant B)                  End                                  Variant B   Variant A
====================== ================================== ==================================== =========== ===========
issue read, rotation   code table ``issue_q``             row-processor ``load_post``          +5.23 ns    +4.82 ns
load step              row-processor ``load_first``       check-unit ``sort_q``                +2.70 ns    +2.14 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +2.97 ns    +2.97 ns
update, inverse shift  check-unit ``update_state``        row-processor ``result_delta``       +1.25 ns    +1.18 ns
write-back             row-processor ``result_hot``       LLR bank flops (``column_q``)        +2.41 ns    +2.36 ns
====================== ================================== ==================================== =========== ===========

3.3 Other units
---------------

The worst static slack into the registers of each other unit, and to the
outputs, is listed below for both tops.

=============== ====================================== ========================================== =========== ===========
Unit            Start (variant B / variant A)          End                                        Variant B   Variant A
=============== ====================================== ========================================== =========== ===========
encoder         encoder input ``last_cut_q``           encoder input ``count_q``                  none        +1.17 ns
register file   ``shadow_q``                           ``shadow_code``                            +1.33 ns    +1.53 ns
code table      sequencer ``issue_q`` / encoder        ``issue_q`` / encoder ``newest_q``         +3.19 ns    +2.48 ns
                ``since_end_q``
exit            exit ``corr_super_q`` /                ``corrected_q`` / ``syndrome_q``           +4.00 ns    +3.68 ns
                ``newest_copy_q``
outputs         APB ``table_index_q`` / encoder        ``apb_prdata`` / ``s_info_tready``         +2.86 ns    +2.15 ns
                input ``pos_q``
sequencer       sequencer ``newest_index_q`` /         sequencer ``issue_q``                      +2.41 ns    +2.38 ns
                ``window_w_q``
slotter         slotter ``in_valid_q`` / code table    stage data ``data_q``                      +3.56 ns    +3.19 ns
                ``applied_q``
message store   row processor ``result_valid``         entry flops (``state_q``)                  +6.49 ns    +6.44 ns
=============== ====================================== ========================================== =========== ===========

The paths of variant A with the least static slack start in the encoder's
information input and in the row processor's update step.

4 Results at M = 32
===================

The reduced size used for layout was synthesized by ``make pnr`` (the
synthesis of ``make synth SYNTH_M=32``) on the sources of release 1.1. Its
figures are listed below.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           213,458                                     210,268
flops                           25,969                                      26,297
area                            3.06 mm²                                    3.04 mm²
worst setup slack, estimate     +0.80 ns, clock met                         +1.30 ns, clock met
worst path, estimate            code table ``applied_q`` to ``context_q``   encoder input ``pos_q`` to ``s_info_tready``
worst setup slack, static       +0.64 ns (total 0 ns)                       +1.17 ns (total 0 ns)
inferred memories               0                                           0
run time                        40 s CPU                                    42 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 32 by the layout estimate and infer no
memory. The margin of variant A by the estimate grew from 0.02 ns in release
1.0 to 1.30 ns, because the encoder's tail decision and the last
information position of its input are now held in registers.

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
