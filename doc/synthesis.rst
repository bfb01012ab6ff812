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

The figures below were measured by ``make synth`` on the sources of this
release. Two timing figures are given. The layout estimate adds the wires
of a rough placement, the clock tree, the buffers at the ports and the
repair of large fan-out nets, and the run is judged by it. The static
figure times the netlist with ideal clocks and wire loads by fan-out alone,
before any repair, so it is pessimistic where a net drives many pins.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           1,822,806                                   1,771,115
flops                           190,549                                     186,697
area                            24.95 mm²                                   24.23 mm²
worst setup slack, estimate     +0.15 ns, clock met                         −0.95 ns, clock missed
worst path, estimate            check-unit ``update_idx`` to row-processor  encoder input ``state_q`` to buffer
                                ``result_delta``                            ``place_q``
worst setup slack, static       −0.25 ns (total −0.61 ns)                   −1.31 ns (total −325.0 ns)
worst path, static              register file ``increment_q`` to            encoder input ``state_q`` to buffer
                                ``count_q``                                 ``place_q``
inferred memories               0                                           0
memory or macro cells           0                                           0
run time                        443 s CPU                                   396 s CPU
=============================== =========================================== ===========================================

Variant B meets the clock at M = 256 by the layout estimate, and variant A
misses it by 0.95 ns inside the encoder's information input, where the
state of the input fans out through a chain of buffers to the place
registers of the 8-beat buffer (section 3.3). Every select that reaches a
whole bank of the window LLR store is registered one-hot, one copy per
column and run of 16 lanes, one stage ahead of its use: the issue read
select in the code table, the write-back select in the row processor, the
commit bank in the slotter and the exit capture bank in the sequencer. The
exit unit decodes the bank of its channel signs and copies its buffer index
and tail flag the same way. The slotter takes the realign of an idle grid
from the line port a clock early, so the grid cycle, the first flag and the
slot strobe that the sequencer reads are registers, and the sequencer reads
W, W−1 and S−1 from its own copies. D, the capture cycle and every cycle at
the ports are unchanged.

The margin by the estimate is small and moves between runs. Runs on
intermediate sources of this release moved the estimate of the same nets by
up to 0.5 ns: one run of variant A missed by 0.55 ns on the sequencer's read
of the applied W with the encoder input at +0.10 ns, and variant B met by
0.40 ns before the sequencer copies. The margins are listed in the
known-issues list.

3.2 Row pipeline
----------------

The row pipeline takes D = 5 cycles from the issue read to the write-back
that the next read sees. The forward rotation runs in the issue cycle, the
load step subtracts the old message and clips the magnitude, the sort step
ranks the eight magnitudes with all-pairs compares, and the update step
forms the messages, the deltas and the inverse rotation. The worst static
slack into each stage of variant B is listed below.

====================== ================================== ==================================== =========
Stage                  Start                              End                                  Slack
====================== ================================== ==================================== =========
issue read, rotation   code table ``issue_hot_q``         row-processor ``load_post``          +5.14 ns
load step              row-processor ``load_first``       check-unit ``sort_q``                +2.01 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +2.97 ns
update, inverse shift  check-unit ``update_state``        row-processor ``result_delta``       +1.19 ns
write-back             row-processor ``result_hot``       LLR bank flops (``column_q``)        +2.24 ns
====================== ================================== ==================================== =========

3.3 Other units
---------------

The worst static slack of variant B into the registers of each other unit,
and to the outputs, is listed below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
register file   counters (``increment_q``)           event counters (``count_q``)       −0.25 ns
slotter         slotter ``cycle_q``                 slotter ``slot_tail_q``            −0.22 ns
code table      sequencer ``issue_q``               code table ``issue_q``             +1.50 ns
exit            exit ``newest_q``                   exit ``edges_q``                   +1.75 ns
sequencer       slotter ``first_q``                 sequencer ``issue_q``              +2.23 ns
outputs         APB read select (``table_index_q``) ``apb_prdata``                     +2.90 ns
message store   row processor ``result_valid``      entry flops (``state_q``)          +6.56 ns
=============== =================================== ================================== ===========

In variant A every stage of the row pipeline meets by the static figure,
the update step with the least slack (+1.22 ns). The worst static slack
into each unit of variant A that misses or has the least slack is listed
below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
encoder         encoder input ``state_q``           buffer ``place_q``                 −1.31 ns
register file   counters (``increment_q``)           event counters (``count_q``)       −0.74 ns
code table      sequencer ``issue_q``               code table ``issue_q``             −0.50 ns
sequencer       slotter ``first_q``                 sequencer ``issue_q``              −0.27 ns
outputs         encoder input ``state_q``           ``s_info_tready``                  +1.13 ns
slotter         slotter ``cycle_q``                 stage data ``data_q``              +1.36 ns
=============== =================================== ================================== ===========

The static figure is taken before any repair of large fan-out nets, so the
small negative slacks of variant B are met by the layout estimate. The miss
of variant A is listed in the known-issues list.

4 Results at M = 32
===================

The reduced size used for layout was synthesized with
``make synth SYNTH_M=32`` on the sources of this release. Its figures are
listed below.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           212,182                                     208,582
flops                           25,398                                      25,629
area                            3.03 mm²                                    2.99 mm²
worst setup slack, estimate     +1.16 ns, clock met                         +0.78 ns, clock met
worst path, estimate            code table ``applied_q`` to ``context_q``   ``apb_pwdata`` to the register file's
                                                                            pending encoder set
worst setup slack, static       +0.62 ns (total 0 ns)                       −0.41 ns (total −2.0 ns)
inferred memories               0                                           0
run time                        44 s CPU                                    45 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 32 by the layout estimate and infer no
memory.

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

Hold, the fast corner, layout and the equivalence check of the netlist
against the RTL were not run. The static slacks are taken before the reset
and clock trees are built and before any repair.
