==========================================
Deming-LDPC Coverage Results
==========================================

.. Ruled banner: coverage.rst : line and branch coverage of the RTL

1 Measurement
=============

``make coverage`` measures the line and branch coverage of the RTL in
``rtl/`` with Verilator 5.052 at M = 32. It builds the top-level testbench
(``dmg_tb_top`` from ``dv/top.f``) and every unit testbench under
``dv/unit/`` with ``--coverage-line --coverage-user --assert``. It then runs
each line of ``dv/tests.list`` at M = 32 with its seed
(``+verilator+seed+N``), ``+TEST=NAME`` and its plusargs, and each unit
testbench with seed 1. The data of all runs is merged with
``verilator_coverage``, and the report is written to
``build/coverage/report.txt``. The target fails when a run fails, when a
build of the top-level testbench fails, or when the total line or the total
branch figure is below 90 %. A unit testbench that does not build in
Verilator is left out and named in the report. ``make coverage-report``
reports the last merged data again, for instance after a change to the
exclusions.

A line of ``dv/tests.list`` with the word ``random-init`` runs with
``+verilator+rand+reset+2``, which draws the start value of every variable
from the seed. Verilator cannot confine this to ``dmg_rx_top``, so the
testbench starts from random values too.

The figures count Verilator's points as Verilator types them. A line point
has type ``line``: a block of statements (``block``) or the body of an
``if``, ``else``, ``elsif`` or ``case`` item. A branch point has type
``branch``: the two outcomes of an ``if`` (``if``, ``else``) or of a
conditional operator (``cond_then``, ``cond_else``). Each point is counted
once at its source position, and its hits are summed over instances,
parameter sets and testbenches. Continuous assignments carry no line points,
so a file of wiring and constants has none. Covergroups and cover
properties are compiled but not counted.

The C++ of every build is compiled without optimization
(``OPT_FAST=-O0``). This shortens the builds from about 15 to 6 minutes and
makes the runs about five times slower, which costs about one minute.

2 Exclusions
============

A point is left out only by an entry of ``dv/coverage/exclusions``, and
every entry states its reason. An entry is anchored on the text of the
source line, not on its number, and an entry that matches no point fails
the report. The entries below were in force.

=============================================== ====== ===========================================
Entry                                           Points Reason
=============================================== ====== ===========================================
every ```ifndef SYNTHESIS`` region of ``rtl/``  146    assertions and the checker logic that feeds
                                                       only them, outside the netlist
``else`` of the corrected-count group guard in  1      at M = 32 the groups fill every partial
``dmg_exit``                                           sum, so the constant guard never fails
=============================================== ====== ===========================================

3 Results at M = 32
===================

The figures below were measured by ``make coverage``. A dash stands for a
file without points of that type.

============================= ================= ================= ========
File                          Line              Branch            Excluded
============================= ================= ================= ========
``dmg_check_unit.sv``         41/41, 100.0 %    32/32, 100.0 %    4
``dmg_code_table.sv``         15/15, 100.0 %    12/12, 100.0 %    1
``dmg_cyclic_shifter.sv``     0/0, −            2/2, 100.0 %      2
``dmg_decoder_core.sv``       0/0, −            0/0, −            5
``dmg_delta_writeback.sv``    10/10, 100.0 %    0/0, −            12
``dmg_exit.sv``               48/48, 100.0 %    47/47, 100.0 %    18
``dmg_llr_store.sv``          8/8, 100.0 %      8/8, 100.0 %      13
``dmg_msg_store.sv``          3/3, 100.0 %      6/6, 100.0 %      4
``dmg_pkg.sv``                0/0, −            0/0, −            0
``dmg_regfile.sv``            45/45, 100.0 %    55/62, 88.7 %     0
``dmg_row_processor.sv``      17/17, 100.0 %    18/18, 100.0 %    68
``dmg_rx_top.sv``             0/0, −            0/0, −            0
``dmg_sequencer.sv``          22/22, 100.0 %    22/22, 100.0 %    20
``dmg_shipped_table.svh``     0/0, −            0/0, −            0
``dmg_slotter.sv``            43/43, 100.0 %    44/44, 100.0 %    0
**total**                     252/252, 100.0 %  246/253, 97.2 %   147
total without exclusions      310/310, 100.0 %  311/342, 90.9 %
============================= ================= ================= ========

Both totals meet the target of 90 %. The top-level runs alone reach
99.1 % of the lines and 95.2 % of the branches. The unit testbench of the
register file adds the encoder side, which only variant A builds, and the
saturation of the event counters.

The run took 7 min 8 s of wall time on two threads: 358 s for the eight
builds (top level 82 s, the slowest unit testbench 82 s) and 68 s for the
21 runs, two at a time. The longest run is ``t_target`` at 48 s.

4 Runs
======

The runs below fed the figures. Twenty passed. A failed run adds no data,
and it fails the target even when the figures are met.

===================== ==== ================================================
Run                   Seed Result
===================== ==== ================================================
``t1_smoke``          1    passed
``t_all_t``           2    passed
``t_random``          3    passed
``t_random``          13   passed
``t_corners``         6    passed
``t_target``          4    passed
``t_cadence``         7    passed
``t_reconfig``        8    passed
``t_reset``           9    passed
``t_regs``            10   passed
``t_random_init``     12   failed, see section 5
``t_sync_set``        21   passed
``t_dec_enable``      22   passed
``t_apply_race``      23   passed
seven unit benches    1    passed: control, cyclic shifter, delta
                           write-back, exit, message store, register file,
                           row processor
===================== ==== ================================================

5 Open Points
=============

The seven missed branch points are the ``if`` outcomes of the refused-set
rules in ``dmg_regfile`` (``check_set``). They are reached: ``t_regs``
reads back each refusal code and compares it with the model. Verilator
5.052 loses the count of an ``if`` whose body ends in ``return``, which a
small function shows as well. With one ``return`` at the end of the
function and an ``if``/``else if`` chain that sets the code, the rules would
be counted.

``t_random_init`` stops in its first cycle on the lane-zero assertion of the
cyclic shifter (``a_lane_zero``), which fails from a random start state in
Verilator and keeps failing after reset. Under an error limit the run
completes and passes its 2529 checks while the assertion fails 1117 times.
The run writes no coverage data, so ``make coverage`` fails until the
assertion holds from a random start.
