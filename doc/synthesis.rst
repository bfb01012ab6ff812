==========================================
Deming-LDPC Synthesis Results
==========================================

.. Ruled banner: synthesis.rst : gate counts, timing and memory check

1 Flow
======

Every shipped top is synthesized from its file list with the macro
``DMG_M`` set to the circulant size: variant B (``dmg_rx_top``) always,
and variant A (``dmg_codec_top``) whenever ``rtl/dmg_codec.f`` exists. The netlist is built for IHP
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
cells                           1,821,664                                   1,772,118
flops                           190,538                                     186,683
area                            24.96 mm²                                   24.24 mm²
worst setup slack, estimate     +0.40 ns, clock met                         −2.57 ns, clock missed
worst path, estimate            slotter commit stage (``commit_step_q``)    ``s_info_tvalid`` to encoder input counter
                                to LLR bank flops (``column_q``)
worst setup slack, static       +0.17 ns (total 0 ns)                       −3.42 ns (total −572.5 ns)
worst path, static              code table ``applied_q`` to sequencer       ``s_info_tvalid`` to encoder input counter
                                ``issue_q``
inferred memories               0                                           1, check failed
memory or macro cells           0                                           0
run time                        478 s CPU                                   494 s CPU
peak memory                     3.5 GB                                      4.2 GB
=============================== =========================================== ===========================================

Variant B meets the clock at M = 256, and variant A misses it on its
encoder input (section 3.3). Every select that reaches a whole bank of the
window LLR store is registered one-hot, one copy per column and run of 16
lanes, one stage ahead of its use: the issue read select in the code
table, the write-back select in the row processor, the commit bank in the
slotter and the exit capture bank in the sequencer. The exit unit decodes
the bank of its channel signs and copies its buffer index and tail flag the
same way. The slotter takes the realign of an idle grid from the line port
a clock early, so the grid cycle, the first flag and the slot strobe that
the sequencer reads are registers. D, the capture cycle and every cycle at
the ports are unchanged.

The margin by the estimate is small. Runs on intermediate sources of this
release moved the estimate of the same select nets by up to 0.5 ns, and
the commit path that is worst now reads the staging buffer through a
binary stage select. The margin is listed in the known-issues list.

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
issue read, rotation   code table ``issue_q``             row-processor ``load_post``          +4.79 ns
load step              row-processor ``load_first``       check-unit ``sort_q``                +2.20 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +2.97 ns
update, inverse shift  check-unit ``update_state``        row-processor ``result_delta``       +1.23 ns
write-back             row-processor ``result_hot``       LLR bank flops (``column_q``)        +2.62 ns
====================== ================================== ==================================== =========

3.3 Other units
---------------

The worst static slack of variant B into the registers of each other unit,
and to the outputs, is listed below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
sequencer       code table ``applied_q``            sequencer ``issue_q``              +0.17 ns
slotter         slotter ``cycle_q``                 slotter ``slot_tail_q``            +0.87 ns
register file   event counters (``count_q``)        event counters (``count_q``)       +1.22 ns
exit            exit ``newest_q``                   exit ``edges_q``                   +2.02 ns
code table      sequencer ``issue_q``               code table ``issue_q``             +3.33 ns
outputs         APB read select (``table_index_q``) ``apb_prdata``                     +3.39 ns
message store   row processor ``result_valid``      entry flops (``state_q``)          +6.30 ns
=============== =================================== ================================== ===========

In variant A every stage of the row pipeline and every decoder unit meets
by the static figure, the issue read with the least slack (+0.90 ns). The
clock is missed on the encoder's information input, where
``s_info_tvalid`` reaches the counters of the input buffer through a long
chain, and by the interrupt of the register file from the same port. The
worst static slack into the units of variant A that miss or have the least
slack is listed below.

=============== =================================== ================================== ===========
Unit            Start                               End                                Slack
=============== =================================== ================================== ===========
encoder         ``s_info_tvalid``                   input buffer ``count_q``           −3.42 ns
register file   ``s_info_tvalid``                   ``irq_q``                          −1.65 ns
code table      ``s_info_tvalid``                   encoder shifts (``send_shifts_q``) +0.89 ns
issue read      code table ``issue_q``              row-processor ``load_post``        +0.90 ns
sequencer       code table ``applied_q``            sequencer ``issue_q``              +0.97 ns
=============== =================================== ================================== ===========

The encoder is outside the decoder units that this page tunes. Its miss
and the memory of section 5 are listed in the known-issues list.

4 Results at M = 32
===================

The reduced size used for layout was synthesized with
``make synth SYNTH_M=32`` on the sources of this release. Its figures are
listed below.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           212,695                                     209,353
flops                           25,387                                      25,615
area                            3.03 mm²                                    3.00 mm²
worst setup slack, estimate     +0.93 ns, clock met                         −0.66 ns, clock missed
worst setup slack, static       +0.08 ns (total 0 ns)                       −1.51 ns (total −22.1 ns)
worst path, static              slotter ``cycle_q`` to code table           ``s_info_tvalid`` to encoder input counter
                                ``context_q``
inferred memories               0                                           1, check failed
=============================== =========================================== ===========================================

Variant B meets the clock at M = 32 and infers no memory. Variant A misses
it on the same information-input path as at M = 256. An earlier run of
variant B at M = 32, on intermediate sources of this release, missed by
0.64 ns on the register file's capture of the pending set from
``apb_pwdata``, a path that meets on the final sources.

5 Memory Check
==============

The stores must be flops with a write enable per bank or entry and explicit
read multiplexers (Deming-LDPC Codec Specification, section 6.5). Every
array that synthesis takes for a memory is listed in ``memories.rpt``, and
every cell of the netlist is checked for the memory and macro flags of its
library. The run fails on any entry of either list and writes both to
``memory_check.txt``. Variant B infers no memory at M = 256 and 32, and
its netlist holds no memory or macro cell. Variant A infers one memory at
both sizes, the slot data of the encoder's information input
(``u_encoder.u_input.slot_data_q``, 8 × 64 bits with 4 read ports at
M = 256), so its runs fail the check.

6 Not Run
=========

Hold, the fast corner, layout and the equivalence check of the netlist
against the RTL were not run. The static slacks are taken before the reset
and clock trees are built and before any repair.
