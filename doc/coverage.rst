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
every ```ifndef SYNTHESIS`` region of ``rtl/``  114    assertions and the checker logic that feeds
                                                       only them, outside the netlist
``else`` of the corrected-count group guard in  1      at M = 32 the groups fill every partial
``dmg_exit``                                           sum, so the constant guard never fails
=============================================== ====== ===========================================

3 Results at M = 32
===================

The figures below were measured by ``make coverage`` in a clean clone of
this release, as CI runs it. A dash stands for a file without points of
that type.

============================= ================= ================= ========
File                          Line              Branch            Excluded
============================= ================= ================= ========
``dmg_check_unit.sv``         21/21, 100.0 %    16/16, 100.0 %    4
``dmg_code_table.sv``         15/15, 100.0 %    12/12, 100.0 %    1
``dmg_cyclic_shifter.sv``     0/0, −            2/2, 100.0 %      6
``dmg_decoder_core.sv``       0/0, −            0/0, −            5
``dmg_delta_writeback.sv``    10/10, 100.0 %    0/0, −            12
``dmg_exit.sv``               48/48, 100.0 %    47/47, 100.0 %    18
``dmg_llr_store.sv``          8/8, 100.0 %      8/8, 100.0 %      13
``dmg_msg_store.sv``          3/3, 100.0 %      6/6, 100.0 %      4
``dmg_pkg.sv``                0/0, −            0/0, −            0
``dmg_regfile.sv``            57/57, 100.0 %    50/50, 100.0 %    0
``dmg_row_processor.sv``      13/13, 100.0 %    16/16, 100.0 %    32
``dmg_rx_top.sv``             0/0, −            0/0, −            0
``dmg_sequencer.sv``          22/22, 100.0 %    22/22, 100.0 %    20
``dmg_shipped_table.svh``     0/0, −            0/0, −            0
``dmg_slotter.sv``            43/43, 100.0 %    44/44, 100.0 %    0
**total**                     240/240, 100.0 %  223/223, 100.0 %  115
total without exclusions      286/286, 100.0 %  286/292, 97.9 %
============================= ================= ================= ========

Both totals meet the target of 90 %, with and without the exclusions. The
run took 432 s: 364 s for the eight builds (the slowest 87 s) and 66 s for
the 21 runs, two at a time.

4 Runs
======

The runs below fed the figures, and all 21 passed. A failed run adds no
data, and it fails the target even when the figures are met.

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
``t_random_init``     12   passed
``t_sync_set``        21   passed
``t_dec_enable``      22   passed
``t_apply_race``      23   passed
seven unit benches    1    passed: control, cyclic shifter, delta
                           write-back, exit, message store, register file,
                           row processor
===================== ==== ================================================

The M = 256 and M = 8 lines of ``dv/tests.list`` run in ``make test`` but
are not measured here.
