==========================================
Deming-LDPC Layout Results
==========================================

.. Ruled banner: layout.rst : layout and equivalence of both tops at M = 32

1 Flow
======

Both shipped tops, variant B (``dmg_rx_top``) and variant A
(``dmg_codec_top``), are laid out whole at the reduced circulant size
M = 32, with the two row processors of the shipped build (R = 2). The full
size (about 4.9 million cells) is synthesized and timed by ``make synth``
only. ``make pnr`` runs, for each top in turn:

1. Synthesis at M = 32 with the script and constraints of ``make synth``
   (Deming-LDPC Synthesis Results, section 4). Registers keep the polarity
   of the RTL, and the run fails on any inferred memory or macro, so the
   window LLR store and the check-message store stay in flops.
2. The stock OpenROAD-flow-scripts on the ``ihp-sg13g2`` platform, from the
   synthesized netlist through floorplan, placement, clock tree, global and
   detailed routing, filler cells, metal density fill and the GDS merge.
   The flow's own synthesis is not run.
3. ``syn/layout/layout_report.py``, which prints the figures of section 4
   and fails on a missing report, a report without the section that it
   needs or a line that it cannot read.

``make eqcheck`` then proves each routed netlist equal to its RTL
(section 5). The tools that run each step and their versions are listed
in ``tools/README.rst``. Both targets run outside CI. ``PNR_VARIANTS=rx``
or ``PNR_VARIANTS=codec`` restricts either target to one top.

2 Settings
==========

One settings file (``syn/layout/config.mk``) serves both tops, and the top
is chosen by the Makefile. The settings are listed below.

=========================== ============================================ =====================================
Setting                     Value                                        Note
=========================== ============================================ =====================================
die                         3950 µm × 3950 µm (15.60 mm²)                both tops
core                        20 µm inside the die                         holds the power ring
utilization at floorplan    46 % of the synthesized cells                about 7.0 mm² of cells
placement density           0.60
routing layers              Metal2 to Metal5                             platform default
power grid                  ring of TopMetal1 and TopMetal2, 5 µm wide,  platform grid
                            Metal1 rails on every row, TopMetal1 and
                            TopMetal2 stripes 2.2 µm wide at 75.6 µm
corners                     slow (1.08 V, 125 °C) and                    both timed and repaired
                            fast (1.32 V, −40 °C)
setup slack margin          0 ns
hold slack margin           0.2 ns                                       on top of the SDC's 0.10 ns
                                                                         hold uncertainty
constraints                 ``syn/dmg.sdc``                              as for synthesis
filler cells                ``sg13g2_fill_1``, ``sg13g2_fill_2``         no decap cells
metal fill                  on, platform rules
=========================== ============================================ =====================================

The constraint file gives the 96 MHz clock (10.417 ns) and separate
minimum and maximum delays on every input and output, as listed in the
Deming-LDPC Synthesis Results, section 2. The clock uncertainty of 0.25 ns
for setup and 0.10 ns for hold is kept after the clock tree is built.

The constraint file times every path from ``rst_n``, but the reset net is
unbuffered until placement has built its tree. A hook that runs where the
flow first reads the constraints (``syn/layout/cut_reset.tcl``) therefore
cuts the paths from ``rst_n`` for the floorplan and placement, and a hook
at the start of the clock tree step (``syn/layout/time_reset.tcl``) takes
the cut back. Recovery, removal and the reset term of ``s_info_tready``
are timed, and repaired, from the clock tree step on, with the constraints
as delivered.

The die was sized for about 50 % utilization once the repair, hold and
clock tree buffers are placed. The platform power grid was kept. Its static
IR drop at the end of the flow is listed in section 4.

3 Corner Reports
================

A third hook runs after the final report (``syn/layout/corner_reports.tcl``)
on the extracted parasitics. It writes, for each corner and for setup and
hold, the five worst paths of each path group and the list of every failing
end, and it counts the signal nets that have no wire. For each corner it
also writes the worst recovery and removal paths (the path group
``asynchronous``) and every path from ``rst_n`` to an output, for setup and
for hold. The report script takes the worst slack and its start and end
points from the first list and the total negative slack from the second.
It fails when a corner has no recovery or removal path, or when a top with
the output ``s_info_tready`` has no setup or hold path from ``rst_n`` to it
at either corner, and a negative slack of any of these fails the layout.
The router's DRC count is taken from its report and from its metrics, and
both must be zero.

4 Results
=========

The figures below were measured by ``make pnr`` on the sources of release
1.7 at commit ``66684b0``. Later commits change no file of ``rtl/`` or
``tools/``, and in ``syn/`` only the report script, which prints the same
figures from these layouts. Slacks are those of the routed and extracted
layout, at 96 MHz, with the port delays of the constraint file and every
path from ``rst_n`` timed. The two tops were laid out at once, on three
threads each, beside the gate-level runs and other simulations.

=============================== =========================== ===========================
Figure                          Variant B (``dmg_rx_top``)  Variant A (``dmg_codec_top``)
=============================== =========================== ===========================
cells synthesized at M = 32     572,780                     569,723
cells (without fillers)         663,475                     658,452
cell area                       8.060 mm²                   8.048 mm²
utilization                     52.8 %                      52.7 %
hold buffers of the clock step  28,126                      33,748
setup, slow, worst              +0.418 ns                   +1.248 ns
setup, slow, total negative     0 ns                        0 ns
hold, slow, worst               +0.394 ns                   +0.430 ns
recovery, slow, worst           +0.418 ns                   +1.285 ns
removal, slow, worst            +1.215 ns                   +1.170 ns
``rst_n`` to ``s_info_tready``, no such port                +1.265 ns setup,
slow                                                        +2.967 ns hold
setup, fast, worst              +4.389 ns                   +2.778 ns
setup, fast, total negative     0 ns                        0 ns
hold, fast, worst               +0.133 ns                   +0.164 ns
recovery, fast, worst           +4.389 ns                   +4.666 ns
removal, fast, worst            +0.649 ns                   +0.634 ns
``rst_n`` to ``s_info_tready``, no such port                +2.778 ns setup,
fast                                                        +1.527 ns hold
router DRC violations           0                           0
nets without wires              0                           0
antenna violations              not read                    not read
slew, capacitance and fan-out   0                           0
violations
wire length                     56.55 m                     48.38 m
worst IR drop, VDD and VSS      1.9 mV, 2.2 mV              2.1 mV, 2.1 mV
run time, floorplan to GDS      562 s                       517 s
verdict                         pass                        pass
=============================== =========================== ===========================

The second row processor, its shifters and the wider store multiplexers
more than double the cells of release 1.2, so the die grew from 2600 µm to
3950 µm on a side. The IR drop is the flow's static analysis with its
vectorless power estimate, which moved by a factor of three between runs
of variant A on two sources of release 1.0. It shows that the platform
grid has margin, and it is no power figure. The run time is the wall time
of the flow on three threads, and synthesis adds about five minutes.

The worst path of each check is listed below, as start and end point.

======== ========= ========================================= =========================================
Top      Check     Start                                     End
======== ========= ========================================= =========================================
B        setup,    ``rst_n``                                 code table ``issue_q[114]`` of processor 1
         slow                                                (recovery)
B        hold,     check unit ``sort_state[13]`` of lane 7   check unit ``update_old_sign[0]`` of the
         slow      of row processor 1                        same lane
B        setup,    ``rst_n``                                 code table ``issue_q[114]`` of processor 1
         fast                                                (recovery)
B        hold,     check unit ``sort_state[3]`` of lane 18   check unit ``update_old_min1[3]`` of the
         fast      of row processor 0                        same lane
B        removal,  ``rst_n``                                 code table ``issue_q[175]`` of processor 0
         both
A        setup,    ``apb_psel``                              register file ``read_select_q[31]``
         slow
A        hold,     check unit ``sort_state[13]`` of lane 7   check unit ``update_old_sign[0]`` of the
         both      of row processor 1                        same lane
A        setup,    ``rst_n``                                 ``s_info_tready`` (its reset term)
         fast
A        recovery, ``rst_n``                                 slotter ``commit_fill_q[0]``
         slow
A        recovery, ``rst_n``                                 write-back ``enable_q[155]``
         fast
A        removal,  ``rst_n``                                 code table ``newest_q[158]`` of the
         both                                                encoder
======== ========= ========================================= =========================================

The fast hold slack of both tops lies under the margin of 0.2 ns that the
repair aims at, but above zero. The worst slow setup path of variant B is
the recovery check of a code-table register, and that of variant A the
register file's decode of an APB select.

The layouts of release 1.6 (commit ``4f4bda9``) passed with worst slow
setup slacks of +0.568 ns (B) and +0.268 ns (A) and worst fast hold slacks
of +0.161 ns and +0.143 ns, those of release 1.4 (commit ``b7aa1ec``) with
+0.283 ns and +1.452 ns and +0.167 ns and +0.164 ns, those of release 1.3
(commit ``5de7237``) with +0.439 ns and +1.061 ns and +0.178 ns and
+0.154 ns, and those of release 1.2 (commit ``f8afabf``, one row processor)
with +2.175 ns and +2.745 ns and +0.182 ns and +0.161 ns.

5 Equivalence
=============

``make eqcheck`` proves the routed netlist of each top (``6_final.v``,
written by the flow without filler cells) equal to a reference that
synthesis writes from the same RTL, with the synthesis stages as hints.
The check runs in mode ``replace`` with free registers: every power-up
state of the netlist must act as some power-up state of the RTL, and
registers need not pair one to one. ``golden_x`` is ``free``, because the
reference holds no x, undriven net or full case at M = 32. The clock is
``clk``, the only clock, and the budget is one hour of wall time. Only an
exit code of 0 passes.

The results on the layouts of section 4 are listed below, read from the
checker's report of each job. The checker compares the outputs with the
registers of both sides free.

=============================== =========================== ===========================
Figure                          Variant B (``dmg_rx_top``)  Variant A (``dmg_codec_top``)
=============================== =========================== ===========================
verdict                         equivalent (exit 0)         equivalent (exit 0)
outputs compared                73                          58
registers, reference and        49,175 and 48,478           49,660 and 49,035
netlist
wall time                       107 s on 4 threads          110 s on 4 threads
peak memory                     7.7 GB                      7.9 GB
=============================== =========================== ===========================

The layouts of releases 1.1, 1.2, 1.3 and 1.6 were proved equivalent as well.

To show that the job can fail, a copy of the routed netlist of variant B
of the run on commit ``8dbb9d3``, with one ``sg13g2_nand2_1`` replaced by an
``sg13g2_and2_1``, was run through the same job by hand. It was refused as not equivalent (exit 1).

The checker's control rule for glitches on clocks and resets is a
best-effort guard, and it signs off no clock-domain crossing. The design
has one clock.

6 Not Run
=========

The following checks were not run on these layouts:

- KLayout DRC and LVS with the kit's decks. The router's own DRC and
  antenna checks are the only physical checks.
- Timing at the typical corner, and timing with more than one extraction
  corner. Both corners use the platform's one set of extraction rules.
- Layout at M = 256. Only synthesis and its estimate cover the full size.
- A simulation of the routed netlist.
- An IR drop analysis with the switching activity of a test.
