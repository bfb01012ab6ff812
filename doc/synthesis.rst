==========================================
Deming-LDPC Synthesis Results
==========================================

.. Ruled banner: synthesis.rst : gate counts, timing and memory check

1 Flow
======

Variant B (``dmg_rx_top``) is synthesized from its file list with the
macro ``DMG_M`` set to the circulant size. The netlist is built for IHP
SG13G2 at the slow corner (1.08 V, 125 °C), and only the standard cells of
that library are linked. Wire loads come from the technology and cell LEF,
so no wire-load model is used. Registers keep the polarity of the RTL, so
an equivalence check can pair them. The cells that the layout platform
bars (``sg13g2_dfrbp_2``, the clock gates and the bus holder) are not used.

``make synth`` runs the synthesis script in ``tools/`` at M = 256 and
writes the netlist and the reports into ``build/synth/rx-m256/``.
``make synth SYNTH_M=32`` does the same at M = 32. A run fails when it
infers a memory or links a macro (section 4), when a report names no
register, when the layout estimate misses the clock, or when its log holds
a warning.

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
until then. The cut also covers the reset term of the APB response. A
layout run sets the environment variable ``DMG_RESET_TIMED`` to 1 once the
reset tree is built, and every path from ``rst_n`` is timed from then on.

Synthesis times setup only. The minimum delays are kept for layout, where
hold is timed.

3 Results at M = 256
====================

3.1 Summary
-----------

The figures below were measured by ``make synth`` on the sources of this
release. Two timing figures are given. The layout estimate adds the wires
of a rough placement, the clock tree, the buffers at the ports and the
repair of large fan-out nets, and the run is judged by it. The static
figure times the netlist with ideal clocks and wire loads by fan-out alone,
before any repair, so it is pessimistic where a net drives many pins.

=============================== ===================================================
Figure                          Value
=============================== ===================================================
cells                           1,814,374
flops                           188,587
area                            24.61 mm²
worst setup slack, estimate     −0.87 ns, clock missed
worst setup slack, static       −1.03 ns (total −14.6 ns)
worst path                      slotter ``in_valid_q`` to sequencer ``issue_q``
inferred memories               0
memory or macro cells           0
run time                        481 s CPU, 3 threads
peak memory                     3.5 GB
=============================== ===================================================

The clock is missed at M = 256 by 0.87 ns, on one control path and no
datapath. The miss is listed in the known-issues list.

3.2 Row pipeline
----------------

The row pipeline takes D = 5 cycles from the issue read to the write-back
that the next read sees. The forward rotation runs in the issue cycle, the
load step subtracts the old message and clips the magnitude, the sort step
ranks the eight magnitudes with all-pairs compares, and the update step
forms the messages, the deltas and the inverse rotation. The worst static
slack into each stage is listed below.

====================== ================================== ==================================== =========
Stage                  Start                              End                                  Slack
====================== ================================== ==================================== =========
issue read, rotation   code table ``issue_q``             row-processor ``load_post``          +2.90 ns
load step              ``load_post``                      check-unit ``sort_q``                +2.75 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +2.97 ns
update, inverse shift  check-unit ``update_*``            row-processor ``result_delta``       +1.13 ns
write-back             row-processor ``result_sel``       LLR bank flops (``column_q``)        +0.02 ns
====================== ================================== ==================================== =========

The write-back spends about 3.5 ns in the buffer tree of the bank select,
which drives 4,096 multiplexers per column. It is the next path to watch.

3.3 Other units
---------------

The worst static slack into the registers of each other unit, and to the
outputs, is listed below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
sequencer       slotter ``in_valid_q``              sequencer ``issue_q``              −1.03 ns
exit            exit ``newest_q``                   exit ``edges_q``                   +1.05 ns
register file   event counters (``count_q``)        event counters (``count_q``)       +1.74 ns
slotter         code table ``applied_q``            staging flops (``data_q``)         +1.77 ns
outputs         APB read select (``table_index_q``) ``apb_prdata``                     +3.40 ns
code table      sequencer ``issue_q``               code table ``issue_q``             +4.12 ns
message store   row processor ``result_valid``      entry flops (``state_q``)          +6.56 ns
=============== =================================== ================================== ===========

The sequencer path starts at a start of frame that realigns an idle grid.
The grid cycle is forced to 0 in the clock in which the start-of-frame beat
sits in the input register, and the sequencer computes its first issue from
that cycle and the newest slot tag in the same clock. The fix is to take
the realign decision from the line port one clock earlier, so that the
grid cycle and the slot strobe come from flops.

4 Memory Check
==============

The stores must be flops with a write enable per bank or entry and explicit
read multiplexers (Deming-LDPC Codec Specification, section 6.5). Every
array that synthesis takes for a memory is listed in ``memories.rpt``, and
every cell of the netlist is checked for the memory and macro flags of its
library. The run fails on any entry of either list and writes both to
``memory_check.txt``. At M = 256 no memory is inferred and the netlist
holds no memory or macro cell.

5 Not Run
=========

M = 32 was not synthesized on the sources of this release. Hold, the fast
corner, layout and the equivalence check of the netlist against the RTL
were not run. The static slacks are taken before the reset and clock trees
are built and before any repair.
