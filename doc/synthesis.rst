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
top, with the two row processors of the shipped build (R = 2), and writes
the netlist and the reports into ``build/synth/rx-m256/`` and
``build/synth/codec-m256/``. ``make synth SYNTH_M=32`` does the same at
M = 32, and ``make synth SYNTH_R=1`` builds one row processor into
``build/synth/rx-m256-r1/`` and ``build/synth/codec-m256-r1/``. A run fails when it infers a memory or links a macro (section 5),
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
=========================== ================= ==========================================

The constraint file times every path from ``rst_n`` with the input delays
above. These are the recovery and removal checks of the registers and the
reset term of ``s_info_tready``, and an integrator who times with the file
as delivered gets all of them. Before placement the reset net is
unbuffered, so each step that runs before the reset tree exists cuts the
paths from ``rst_n`` in its own script. The synthesis script does so after
it reads the constraints, so synthesis times the data pins only. The
layout cuts them until the clock tree step (Deming-LDPC Layout Results,
section 2).

Synthesis times setup only. The minimum delays are kept for layout, where
hold is timed.

3 Results at M = 256
====================

3.1 Summary
-----------

Release 1.7 was synthesized for variant B by ``make synth VARIANTS=rx
SYN_THREADS=8`` on the final sources of the release, with nothing else
running on the machine. It has 5,230,646 cells with 361,536 flops and
63.09 mm², and meets 96 MHz by the layout estimate with 0.41 ns to spare
(1,318 s wall, 3,676 s CPU, 22.2 GB peak on eight threads, against 17.5 GB
on two). No memory is inferred and no macro is linked. The register-file
endpoints that missed in release 1.6 now meet by 0.98 ns or more. By the
static figure 13 endpoints miss, by up to 0.046 ns (total −0.357 ns), all
on one path of the write-back: from row processor 0's decoded select
``result_hot`` through the delta select and the saturating add into
column 1 of the LLR store banks (bits 281 to 284 and 1,289 to 1,292). This
is the path that missed by 0.033 ns in release 1.4. Its saturating adds
were written with one exit in this release, with the same function, and
whether that moved the path was not tested. This was one attempt at the
figure, and a second was not made in the time of the release (known issue
K7).

Variant A of release 1.7 was synthesized after it by ``make synth
VARIANTS=codec SYN_THREADS=8`` on the same sources, again alone on the
machine, because its exit unit, write-back, settle unit, register file and
code table changed. It has 5,175,166 cells with 358,645 flops and
62.35 mm², and meets 96 MHz by the layout estimate with 0.25 ns to spare,
on the path from the encoder's ``wrap`` to its ``changes_q``. By the static
figure every endpoint meets the clock, the worst by +0.144 ns (total 0 ns),
from the encoder's ``wrap`` into the interrupt register; the worst
write-back endpoint, on the path that misses in variant B, meets by
+0.266 ns. No memory is inferred and no macro is linked. The run took
535 s wall and 1,262 s of CPU on eight threads, with a peak of 22.6 GB by
the tool's report (23.1 GB resident by the operating system), on a machine
that ran the regression in about half the time of the one that measured
release 1.6.

Release 1.6 (puncturing) was synthesized for variant B by ``make synth``
on commit ``d90a592``, the sources of the release before two changes to
the register file. It has 5,234,135 cells with 361,493 flops and
63.18 mm², and meets 96 MHz by the layout estimate with 0.03 ns to spare
(2,249 s CPU, 17.5 GB peak). By the static figure five endpoints miss, by
up to 3.67 ns (total −17.78 ns), all in the register file: the counts of
sent parity beats that the beat rules of APPLY need were worked out from
the APB write data, behind the port's input delay of 3.125 ns. This was
the first attempt at the figure. The second attempt counts the beats in
the setup phase of the write, from registers, and checks the beat rules in
a register of their own (commit ``ff82504``). It was synthesized at M = 32
only (``make synth SYNTH_M=32``, variant A), where every register-file
endpoint meets the clock and the worst static endpoint is the encoder's
frame-start match at −0.97 ns (estimate met by 0.36 ns), a net of large
fan-out that the layout repairs. Variant A was then synthesized at M = 256
on the final sources (commit ``5c70867``, the RTL of ``ff82504``): 5,165,644
cells with 358,645 flops and 62.35 mm², the clock met by 0.24 ns by the
layout estimate, and every endpoint met by the static figure, the worst by
+0.045 ns (total 0 ns), from the encoder's ``wrap`` into the interrupt
register (1,928 s CPU, 16.4 GB peak). The encoder's rotator, negative in
release 1.3, no longer shows a negative endpoint. Variant B was not
synthesized again at M = 256 with the final register file (known issue
K7).

Release 1.4 (early stopping) was synthesized for variant B only, by ``make
synth VARIANTS=rx`` on commit ``472d24a``, on a machine shared with a full
CI run, after two runs had been stopped by the kernel for lack of memory.
It has 5,089,356 cells with 361,049 flops and 61.72 mm², and meets 96 MHz
by the layout estimate with 0.001 ns to spare. By the static figure one
endpoint misses by 0.033 ns (total −0.033 ns): the write-back's data into
bank 14 of the LLR store, from row processor 0's decoded select
``result_hot``, a path of the write-back that early stopping changed (its
sums now also feed the compare of the signs). The cause was not traced
further. This is a miss of the static target of the feature, listed as known
issue K7 with this figure. It was measured once, and there was no time for
a second attempt. Variant A was not synthesized at M = 256 for release 1.4,
for the same reason, and its figures below are those of release 1.3. The
layout at M = 32 of both tops meets setup and hold at both corners
(Deming-LDPC Layout Results, section 4).

The figures below were measured by ``make synth`` on the sources of release
1.3 (commit ``171274c``), before early stopping. Two timing figures are given. The layout estimate
adds the wires of a rough placement, the clock tree, the buffers at the
ports and the repair of large fan-out nets, and the run is judged by it.
The static figure times the netlist with ideal clocks and wire loads by
fan-out alone, before any repair, so it is pessimistic where a net drives
many pins.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           4,892,935                                   4,822,358
flops                           360,384                                     357,359
area                            60.28 mm²                                   59.62 mm²
worst setup slack, estimate     +0.04 ns, clock met                         +0.04 ns, clock met
worst path, estimate            sequencer ``exit_q`` to exit syndrome       row processor ``load_first`` to check-unit
                                ``counts_q``                                ``sort_q`` (load step)
worst setup slack, static       +0.15 ns (total 0 ns)                       −0.42 ns (total −5.63 ns)
worst path, static              sequencer ``newest_index_q`` to             encoder ``rotate_shift_q`` to ``ahead_q``
                                ``issue_q``                                 (the rotator's QSN network)
inferred memories               0                                           0
memory or macro cells           0                                           0
run time                        1,325 s CPU, 15.7 GB peak                   1,646 s CPU, 18.1 GB peak
=============================== =========================================== ===========================================

Both tops meet the clock at M = 256 by the layout estimate, with 0.04 ns
to spare, so the margin is very small (known issue K7). Variant A has
negative endpoints by the static figure, all in the encoder's rotator,
which forms Z minus the shift in the cycle of its rotation where every
other QSN network takes registered amounts. The layout at M = 32 meets
setup there with +1.061 ns (Deming-LDPC Layout Results, section 4).

The second row processor, with its own 16 QSN shifters and 256 check units,
a second issue port and write-back port of the window LLR store and the
larger stores (20 banks and 16 message entries) more than double the cells
of release 1.2 (2.26 M and 2.22 M). Two paths were closed on the way. The
pair's write-back first decided in its own cycle which bank both row blocks
share, and the enables of 10,000 flops each waited for that decision (a
miss of 0.45 ns by the estimate). The write-back now plans its enables and
data selects at the issue and carries them to the write cycle in
registers, one copy for each lane run. The register file then held the
longest path, from the shadow W through ⌈W/R⌉ and S into the fit check
(a miss of 0.31 ns), and it now keeps those terms in registers that load
as W and I are written.

The release 1.2 build with one row processor is synthesized by ``make synth
SYNTH_R=1`` (section 3.4).

After these runs the write-back's pair order was moved into one function
that the plan and its check share. A miter of the delta write-back at
M = 8 proved the new text equal to the synthesized one at every output, at
R = 2 and R = 1, so synthesis, layout and equivalence were not rerun.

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
issue read, rotation   code table ``issue_q``             row-processor ``load_post``          +1.99 ns    +0.20 ns
load step              row-processor ``load_first``       check-unit ``sort_q``                +2.11 ns    +1.36 ns
sort step              check-unit ``sort_q``              check-unit ``update_min2``           +3.48 ns    +2.40 ns
update, inverse shift  check-unit ``update_old_hot``      row-processor ``result_delta``       +1.92 ns    +1.27 ns
write-back             row-processor ``result_hot``       LLR bank flops (``column_q``)        +0.40 ns    +0.69 ns
====================== ================================== ==================================== =========== ===========

3.3 Other units
---------------

The worst static slack into the registers of each other unit, and to the
outputs, is listed below for both tops.

=============== ====================================== ========================================== =========== ===========
Unit            Start (variant B / variant A)          End                                        Variant B   Variant A
=============== ====================================== ========================================== =========== ===========
encoder         encoder ``rotate_shift_q``             encoder ``ahead_q``                        none        −0.42 ns
sequencer       sequencer ``newest_index_q``           sequencer ``issue_q``                      +0.15 ns    +1.12 ns
exit            exit ``syndrome_q``                    ``counts_q``                               +0.43 ns    +1.08 ns
code table      sequencer ``issue_q``                  code table ``issue_q``                     +0.66 ns    +1.13 ns
register file   ``write_select_q`` / event             event counter ``high_next_q``              +2.69 ns    +1.17 ns
                ``carry_q``
outputs         APB ``table_index_q`` / encoder        ``apb_prdata`` / ``s_info_tready``         +2.82 ns    +2.44 ns
                ``wrap``
slotter         slotter ``idle_q`` / ``first_q``       stage data ``data_q``                      +2.79 ns    +2.76 ns
message store   row processor ``result_valid``         entry flops (``state_q``)                  +4.88 ns    +4.54 ns
=============== ====================================== ========================================== =========== ===========

The paths of variant A with the least static slack end in the encoder's
parity (``ahead_q``), after the QSN network of its rotator. Registering the
rotator's amounts, as the row processor and the exit unit do, would take
the subtraction of the shift from Z off that path. It was left for a later
release, because the layout estimate meets the clock and the layout,
equivalence and gate-level runs were made on the sources of this release.

3.4 One row processor
---------------------

A build with one row processor (R = 1, the decoder of release 1.2) was
synthesized once, for variant B, by ``make synth SYNTH_R=1`` on the same
sources. Its figures are listed below.

=============================== ===========================================
Figure                          Variant B (``dmg_rx_top``), R = 1
=============================== ===========================================
cells                           2,259,621
flops                           199,527
area                            29.07 mm²
worst setup slack, estimate     +0.02 ns, clock met
worst path, estimate            row-processor ``load_first`` to check-unit
                                ``sort_q`` (load step)
worst setup slack, static       +0.50 ns (total 0 ns)
worst path, static              exit ``corr_group_q`` to ``counts_q``
inferred memories               0
run time                        639 s CPU, 7.0 GB peak
=============================== ===========================================

The build meets the clock by the estimate and has no negative endpoint.
Variant A was not synthesized at R = 1.

4 Results at M = 32
===================

The reduced size used for layout was synthesized by ``make pnr`` (the
synthesis of ``make synth SYNTH_M=32``) on the sources of release 1.3
(commit ``5de7237``, whose RTL is that of section 3). Its figures are
listed below.

=============================== =========================================== ===========================================
Figure                          Variant B (``dmg_rx_top``)                  Variant A (``dmg_codec_top``)
=============================== =========================================== ===========================================
cells                           541,182                                     535,128
flops                           47,730                                      48,159
area                            6.99 mm²                                    6.94 mm²
worst setup slack, estimate     +0.44 ns, clock met                         +0.08 ns, clock met
worst path, estimate            row-processor ``load_first`` to check-unit  row-processor ``load_first`` to check-unit
                                ``sort_q`` (load step)                      ``sort_q`` (load step)
worst setup slack, static       +1.19 ns (total 0 ns)                       +0.85 ns (total 0 ns)
inferred memories               0                                           0
run time                        158 s CPU                                   168 s CPU
=============================== =========================================== ===========================================

Both tops meet the clock at M = 32 by the layout estimate and by the
static figure, and infer no memory. The first run of this release at
M = 32 missed the clock by 2.09 ns by the estimate, on the issue request
from the sequencer to the code table, whose bank bits set the offset of
every group and fanned out to every shift, tail and presence lookup of
three contexts and two processors. The sequencer now carries each group's
offset decoded one-hot and registered, one copy per group, and the code
table applies it last as a rotation of the looked-up edges.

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
