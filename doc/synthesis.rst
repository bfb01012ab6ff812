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

The figures below were measured by ``make synth``. Two timing figures are
given. The layout estimate adds the wires of a rough placement, the clock
tree, the buffers at the ports and the repair of large fan-out nets, and
the run is judged by it. The static figure times the netlist with ideal
clocks and wire loads by fan-out alone, before any repair, so it is
pessimistic where a net drives many pins.

=============================== ===================================================
Figure                          Value
=============================== ===================================================
cells                           1,913,807
flops                           193,413, all ``sg13g2_dfrbpq``
area                            25.26 mm² (flops 9.47 mm²)
worst setup slack, estimate     −2.76 ns, clock missed
worst setup slack, static       −4.16 ns (total −9,754 ns)
worst path                      ``apb_paddr`` to the event counters
                                (``u_regfile.count_q[180]``)
inferred memories               1 (section 4)
memory or macro cells           0
run time                        5 min 43 s wall, 482 s CPU, 3 threads
peak memory                     4.05 GB
=============================== ===================================================

The clock is missed at M = 256. Because the counter path misses by far, the
whole build is aimed at a longer period and every path is given the time
of that period. The stage figures below are therefore measured on a
netlist that is not yet built for 96 MHz.

3.2 Row pipeline
----------------

The row pipeline takes D = 5 cycles from the issue read to the write-back
that the next read sees. The worst static path into each stage is listed
below. The layout estimate puts every stage within the period, and the
minimum search has 0.01 ns to spare there.

====================== ================================ ============================== ========= =========
Stage                  Start                            End                            Arrival   Slack
====================== ================================ ============================== ========= =========
issue read             issue select (code table)        row-processor input register   4.39 ns   +5.56 ns
forward shift          shift amount (``load_edges``)    check-unit ``sort_q``          9.02 ns   +0.89 ns
minimum search         check-unit ``sort_q``            check-unit ``update_min1``     13.80 ns  −3.85 ns
update, inverse shift  check-unit ``update_state``      ``result_delta``               9.22 ns   +0.69 ns
write-back             bank select (``result_sel``)     LLR bank flops                 9.32 ns   +0.61 ns
====================== ================================ ============================== ========= =========

Each arrival holds all the time that the build gave away for area, so the
sum of the five (45.7 ns) does not measure the shortest pipeline.

The minimum search fails. Its path runs through the magnitude and clip of
q and then the three levels of the two-smallest tree, each level a ripple
compare and a buffered select of about 3.5 ns. The forward shift and the
write-back each spend 3 to 4 ns in the buffer tree of a select that drives
2,048 to 4,096 multiplexers.

3.3 Other units
---------------

The worst static path into the registers of each other unit, and to the
outputs, is listed below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
register file   ``apb_paddr``                       event counters (``count_q``)       −4.16 ns
outputs         ``apb_paddr``                       ``apb_prdata``                     −1.18 ns
sequencer       slotter ``in_valid_q``              sequencer ``issue_q``              −0.70 ns
exit            sequencer ``exit_q``                exit capture (``post_q``)          +0.35 ns
slotter         code table ``applied_q``            slotter ``slot_tail_q``            +1.60 ns
code table      sequencer ``issue_q``               code table ``issue_q``             +2.27 ns
message store   row processor ``result_valid``      entry flops (``state_q``)          +6.36 ns
=============== =================================== ================================== ===========

The counter path decodes the APB address and byte strobes and runs the
33-bit saturating add of the counter in the same cycle, after an input
delay of 30 % of the period. The APB read path meets the layout estimate
with 0.06 ns and the exit capture with 0.003 ns.

4 Memory Check
==============

The stores must be flops with a write enable per bank or entry and explicit
read multiplexers (Deming-LDPC Codec Specification, section 6.5). Every
array that synthesis takes for a memory is listed in ``memories.rpt``, and
every cell of the netlist is checked for the memory and macro flags of its
library. The run fails on any entry of either list and writes both to
``memory_check.txt``.

At M = 256 the window LLR store and the check-message store infer no
memory, and the netlist holds no memory or macro cell. The slotter's
staging buffers (``u_core.u_slotter.stage_data_q``, 2 × 3,072 bits) are
inferred as a memory, so ``make synth`` fails on them.

5 Results at M = 32
===================

``make synth SYNTH_M=32`` gives 221,691 cells, 25,788 flops and 3.07 mm²
in 41 s (0.62 GB). The layout estimate misses the clock by 1.28 ns on the
same counter path, and the minimum search misses by 2.25 ns in the static
timing. The staging buffers (2 × 384 bits) are inferred as a memory here
too.

6 Not Run
=========

Hold, the fast corner, layout and the equivalence check of the netlist
against the RTL were not run. The static slacks are taken before the reset
and clock trees are built and before any repair.
