==========================================
Deming-LDPC Coverage Results
==========================================

.. Ruled banner: coverage.rst : line, branch and cover point coverage

1 Measurement
=============

``make coverage`` measures three figures with Verilator 5.052 at M = 32:
the line and the branch coverage of the RTL in ``rtl/``, and the bins of
the covergroups listed in the Deming-LDPC Test Plan, section 3. It builds
the top-level testbench (``dmg_tb_top`` from ``dv/top.f``) and every unit
testbench under ``dv/unit/`` with ``--coverage-line --coverage-user
--assert``. It then runs each line of ``dv/tests.list`` at M = 32 with its
seed (``+verilator+seed+N``), ``+TEST=NAME`` and its plusargs, and each unit
testbench with seed 1, ``COV_JOBS`` runs at a time. ``verilator_coverage --write``
merges the data of the runs that passed into ``build/coverage/merged.dat``,
and ``dv/coverage/dmg_coverage.py`` applies the exclusions to the merged
data and sums the figures. The report is written to
``build/coverage/report.txt``.

The target is met when all of the following hold:

- every build that a run needs succeeds, and every run passes,
- the total line and the total branch figure of ``rtl/`` are at least
  90 % after the exclusions,
- every bin of every covergroup in the data is hit, or is left out by an
  exclusion,
- every covergroup of the test plan is present in the data, and every
  exclusion matches at least one point,
- every file of ``rtl/`` that holds logic has at least one line or branch
  point in the merged data, before the exclusions.

A run passes when it exits with 0, its last closing count holds at least
one pass and no failure, its log holds no ``%Error`` line and it wrote its
coverage data. ``make coverage-report`` reports the last runs again, for
instance after a change to the exclusions.

Lines of ``dv/tests.list`` with the word ``loopback`` run on the loopback
testbench (``dmg_lb_top`` from ``dv/loopback/loopback.f``), whose far
decoder is ``dmg_rx_top``, or ``dmg_codec_top`` with ``+FAR=A``. Lines
with the word ``codec`` run on the variant A testbench
(``dv/top_codec.f``, built from ``rtl/dmg_codec.f``), and they count
toward the figures, so the lines and branches of the encoder join the 90 %
target. A missing file list fails that build and every run that needs it.
As in the regression, a loopback or variant A run passes only when the
coded frames that it dumps pass the H check of ``dv/scripts/dmg_code.py``.

A line with the word ``random-init`` runs with
``+verilator+rand+reset+2``, which draws the start value of every variable
from the seed. Verilator cannot confine this to the design, so the
testbench starts from random values too.

The figures count Verilator's points as Verilator types them. A line point
has type ``line``: a block of statements (``block``) or the body of an
``if``, ``else``, ``elsif`` or ``case`` item. A branch point has type
``branch``: the two outcomes of an ``if`` (``if``, ``else``) or of a
conditional operator (``cond_then``, ``cond_else``). Each point is counted
once at its source position, and its hits are summed over instances,
parameter sets and testbenches. Continuous assignments carry no line points,
so a file of wiring and constants has none.

A file that no build compiled has no points either, so the report decides
from the source text which files must have them. A file of ``rtl/`` holds
logic when, outside comments and strings, it contains a procedural block
(``always``, ``always_ff``, ``always_comb``, ``always_latch``, ``initial``
or ``final``, but not a deferred ``assert final``), or a function or task
inside a module or interface. Such a file without a single line or branch
point in the merged data, counted before the exclusions, fails the report.
The functions of a package are not counted, because Verilator 5.052 places
no point in them (seen on a small package whose function holds a loop and
an ``if``, called from a module). The three helper functions of
``dmg_pkg.sv`` are therefore measured by no figure. A file whose every
point lies inside ```ifndef SYNTHESIS`` (``dmg_decoder_core.sv`` and
``dmg_qsn_shifter.sv``) reads 0/0
after the exclusions, but it has points before them and passes the rule.

Under ``--coverage-user`` Verilator records every bin of a covergroup as a
point of type ``covergroup``, and the bins of a plain cross as well. Each
bin is counted once by its name (``cg_set.t_by_table.two_x_zero``), with its
hits summed over the runs. The bins of an array are named by their index
from 0, not by their value, so ``cg_z.cp_q.values[0]`` is Q = 1 and
``cg_z.q_by_p.values[1]_x_long_`` is Q = 2 with P above 16. Verilator
returns 0 from ``get_coverage()`` and ignores ``binsof``, so the figures
that the testbench prints at the end of a run read 0.0 % and are not used.
Cover properties are compiled but not counted.

The C++ of every build is compiled without optimization
(``OPT_FAST=-O0``), which shortens the builds more than it slows the runs.

2 Exclusions
============

A point or a bin is left out only by an entry of
``dv/coverage/exclusions``, and every entry states its reason. An entry for
the RTL is anchored on the text of the source line, not on its number. An
entry for a covergroup names the bin, with ``*`` and ``?`` as wildcards,
and its brackets are taken literally, so ``values[3]`` names the bin of
index 3. The entries below were in force.

=============================================== ====== ===========================================
Entry                                           Points Reason
=============================================== ====== ===========================================
every ```ifndef SYNTHESIS`` region of ``rtl/``  240    assertions and the checker logic that feeds
                                                       only them, outside the netlist
``cg_z.q_by_p.values[3]_x_least``               1      APPLY refuses Q = 4 at P = 8 with
                                                       FIT_BEATS (4Q > P), so no frame is
                                                       accepted there
``cg_z.q_by_p.values[3]_x_short_``              1      APPLY refuses Q = 4 at P = 9 to 15 with
                                                       FIT_BEATS
``cg_z.q_by_p.values[2]_x_least``               1      APPLY refuses Q = 3 at P = 8 with
                                                       FIT_BEATS
=============================================== ====== ===========================================

The release 1.1 entry for the ``else`` of the corrected-count group guard
in ``dmg_exit_syndrome.sv`` was removed, because release 1.2 no longer has
that guard and an entry that matches no point fails the report.

3 Results at M = 32
===================

The figures below were measured by ``make coverage`` in ``.ci/run`` on a
clean clone of the sources of release 1.4 (commit ``472d24a``), in the
shipped build with two row processors (R = 2). The lines of
``dv/tests.list`` that run at R = 1 are not in these runs. The line figure
is 99.1 % (431 of 435) and the branch figure 99.6 % (466 of 468) after the
exclusions, every bin that is not excluded is hit (224 of 224, with the 14
of ``cg_es`` and ``cg_es_pass``), and every one of the 137 runs passed. The per-file table below is that of release 1.3, and the
release 1.4 figures of the changed files are ``dmg_check_unit.sv`` 27/27
and 18/18, ``dmg_code_table.sv`` 38/38 and 32/32, ``dmg_delta_writeback.sv``
38/42 and 34/36, ``dmg_row_processor.sv`` 18/18 and 20/20 and
``dmg_sequencer.sv`` 42/42 and 32/32 (lines and branches). A dash stands
for a file without points of that type.

============================= ================= ================= ========
File                          Line              Branch            Excluded
============================= ================= ================= ========
``dmg_check_unit.sv``         25/25, 100.0 %    18/18, 100.0 %    4
``dmg_code_table.sv``         36/36, 100.0 %    30/30, 100.0 %    18
``dmg_codec_top.sv``          0/0, −            0/0, −            0
``dmg_decoder_core.sv``       0/0, −            0/0, −            24
``dmg_delta_writeback.sv``    25/29, 86.2 %     18/20, 90.0 %     34
``dmg_enc_input.sv``          33/33, 100.0 %    62/62, 100.0 %    0
``dmg_encoder.sv``            36/36, 100.0 %    64/64, 100.0 %    5
``dmg_exit.sv``               11/11, 100.0 %    20/20, 100.0 %    13
``dmg_exit_syndrome.sv``      49/49, 100.0 %    38/38, 100.0 %    1
``dmg_llr_store.sv``          11/11, 100.0 %    6/6, 100.0 %      21
``dmg_msg_store.sv``          6/6, 100.0 %      8/8, 100.0 %      9
``dmg_pkg.sv``                0/0, −            0/0, −            0
``dmg_qsn_network.sv``        0/0, −            10/10, 100.0 %    0
``dmg_qsn_shifter.sv``        0/0, −            0/0, −            8
``dmg_reg_events.sv``         10/10, 100.0 %    16/16, 100.0 %    7
``dmg_reg_pkg.sv``            0/0, −            0/0, −            0
``dmg_regfile.sv``            62/62, 100.0 %    46/46, 100.0 %    2
``dmg_row_processor.sv``      15/15, 100.0 %    16/16, 100.0 %    44
``dmg_rx_top.sv``             0/0, −            0/0, −            0
``dmg_sequencer.sv``          34/34, 100.0 %    28/28, 100.0 %    39
``dmg_shipped_table.svh``     0/0, −            0/0, −            0
``dmg_slotter.sv``            47/47, 100.0 %    58/58, 100.0 %    11
**total**                     400/404, 99.0 %   438/440, 99.5 %   240
total without exclusions      528/532, 99.2 %   542/552, 98.2 %
============================= ================= ================= ========

The points that no run hit are the floor arms of the two saturating adds
of ``dmg_delta_writeback.sv``: the ``else if (sum <= SUM_FLOOR)`` arm and
its branch of the single add (lines 37 and 39) and the three floor arms and
their branch of the pair's add (lines 54 to 60). The write-back unit
testbench drives deltas that push posteriors past −127 and compares every
bank with its own reference in the simulator, and ``t_r_rails`` reaches
−127 at the soft output, yet the merged data shows no hit of these arms.
Why was not traced (known issue K29). The encoder's files count in the
totals, and the rules of section 1 on files without logic, package
functions and ```ifndef SYNTHESIS`` regions are unchanged.

The bins of the covergroups are counted in the table below. The groups
``cg_pair``, ``cg_context`` and ``cg_wide`` are new in release 1.3: an issue
step with one row block, with two of different frames and with two of one
frame sharing posteriors, by even and odd W; one to three frames in flight;
and W of 4 to 8, 9 to 15 and 16.

=========== =========== ========
Group       Bins hit    Excluded
=========== =========== ========
cg_code     13/13       0
cg_context  3/3         0
cg_error    10/10       0
cg_frame    11/11       0
cg_info     8/8         0
cg_j        14/14       0
cg_j_change 14/14       0
cg_j_edge   20/20       0
cg_output   12/12       0
cg_pair     5/5         0
cg_pause    8/8         0
cg_reset    2/2         0
cg_set      52/52       0
cg_wide     3/3         0
cg_z        21/21       3
cg_z_change 14/14       0
**total**   210/210     3
=========== =========== ========

4 Runs
======

The runs below fed the figures. A failed run adds no data, and it fails the
target even when the figures are met. The unit benches are control, delta
write-back, encoder, events, exit, message store, QSN shifter, register
file and row processor. Verilator draws other random values than the
simulator, so a run can fail here and pass in ``make test`` or the other
way round. In this measurement the twelve builds and 120 runs took 1,953 s
within ``.ci/run``, sharing the machine with the other checks, and the
loopback testbench is the longest build (441 s).

Release 1.3 added eleven runs, all passed: ``t_r_pairs`` (seeds 111, and
112 on variant A), ``t_r_odd_w`` (113), ``t_r_rails`` (115),
``t_r_contexts`` (117), ``t_target`` at W = 16 (119), ``t_r_reset`` (120,
and 121 on variant A), ``t_r_regs`` (122), ``t_random`` (124) and
``t_codec_random`` (125). The table lists the runs of release 1.2, which
all passed again.

======================== ==== ================================== ========
Run                      Seed Testbench                          Result
======================== ==== ================================== ========
``t1_smoke``             1    variant B                          passed
``t_all_t``              2    variant B                          passed
``t_random``             3    variant B                          passed
``t_random``             13   variant B                          passed
``t_corners``            6    variant B                          passed
``t_tables``             44   variant B                          passed
``t_target``             4    variant B                          passed
``t_cadence``            7    variant B                          passed
``t_reconfig``           8    variant B                          passed
``t_reset``              9    variant B                          passed
``t_regs``               10   variant B                          passed
``t_counters``           28   variant B                          passed
``t_random_init``        12   variant B, random start            passed
``t_sync_set``           21   variant B                          passed
``t_dec_enable``         22   variant B                          passed
``t_apply_race``         23   variant B                          passed
``t_j_change``           61   variant B                          passed
``t_j_back_to_back``     62   variant B                          passed
``t_j_tails``            63   variant B                          passed
``t_j_first_blocks``     64   variant B                          passed
``t_j_shifts``           65   variant B                          passed
``t_j_llr``              66   variant B                          passed
``t_j_reset``            67   variant B                          passed
``t_j_regs``             68   variant B                          passed
``lb_wp_change``         31   loopback                           passed
``lb_wp_change``         47   loopback, far A                    passed
``lb_wp_change``         56   loopback, far A, info errors       passed
``lb_pauses``            32   loopback                           passed
``lb_pauses``            36   loopback                           passed
``lb_pauses``            44   loopback, far A                    passed
``lb_sync_set``          33   loopback                           passed
``lb_sync_set``          34   loopback                           passed
``lb_sync_set``          48   loopback, far A                    passed
``lb_tx_reset``          35   loopback                           passed
``lb_tx_reset``          49   loopback, far A                    passed
``lb_tx_reset``          55   loopback, info errors              passed
``lb_resets``            37   loopback                           passed
``lb_resets``            50   loopback, far A                    passed
``lb_info_errors``       45   loopback                           passed
``lb_info_errors``       51   loopback, far A                    passed
``lb_enc_enable``        46   loopback, far A                    passed
``lb_enc_enable``        52   loopback                           passed
``lb_j_change``          60   loopback                           passed
``lb_j_change``          61   loopback, far A                    passed
``lb_pauses``            64   loopback, J = 3                    passed
``lb_pauses``            65   loopback, J = 3, far A             passed
``lb_info_errors``       66   loopback, J = 3                    passed
``lb_info_errors``       67   loopback, J = 3                    passed
``lb_info_errors``       68   loopback, J = 3, far A             passed
``lb_sync_set``          69   loopback, J change                 passed
``lb_sync_set``          70   loopback, J change, far A          passed
``lb_tx_reset``          71   loopback, J = 3                    passed
``lb_tx_reset``          72   loopback, J = 3, far A             passed
``lb_pauses``            73   loopback, J = 3                    passed
``lb_z_sweep``           80   loopback                           passed
``lb_z_sweep``           81   loopback, far A                    passed
``lb_z_sweep``           83   loopback, J = 3                    passed
``lb_z_back_to_back``    84   loopback                           passed
``lb_z_back_to_back``    85   loopback, far A                    passed
``lb_cutoff``            87   loopback                           passed
``lb_cutoff``            88   loopback, far A, Q = 1             passed
``lb_pauses``            89   loopback, Q = 1                    passed
``lb_pauses``            90   loopback, Q = 3, far A             passed
``lb_info_errors``       91   loopback, Q = 2                    passed
``lb_tx_reset``          92   loopback, Q = 2                    passed
``lb_tx_reset``          93   loopback, Q = 1, far A             passed
``t1_smoke``             31   variant A                          passed
``t_regs``               32   variant A                          passed
``t_codec_regs``         42   variant A                          passed
``t_codec_walk``         33   variant A                          passed
``t_codec_tlast``        35   variant A                          passed
``t_codec_tlast``        36   variant A                          passed
``t_codec_reset``        37   variant A                          passed
``t_codec_random``       38   variant A                          passed
``t_codec_random``       39   variant A                          passed
``t_codec_random``       40   variant A                          passed
``t_j_regs``             72   variant A                          passed
``t_j_reset``            76   variant A                          passed
``t_codec_j_change``     73   variant A                          passed
``t_codec_j_tails``      74   variant A                          passed
``t_z_change``           81   variant B                          passed
``t_z_back_to_back``     83   variant B                          passed
``t_z_shifts``           85   variant B                          passed
``t_z_tails``            87   variant B                          passed
``t_z_tails``            105  variant A                          passed
``t_z_target``           88   variant B, Q = 2                   passed
``t_z_target``           90   variant B, Q = 1                   passed
``t_z_target``           91   variant B, Q = 2                   passed
``t_z_codes``            92   variant B                          passed
``t_z_codes``            94   variant A                          passed
``t_z_cadence``          95   variant B                          passed
``t_z_reset``            97   variant B                          passed
``t_z_reset``            107  variant A                          passed
``t_random``             101  variant B, Z drawn                 passed
``t_codec_random``       103  variant A, Z drawn                 passed
``t_z_codec_change``     98   variant A                          passed
``t_z_codec_tlast``      100  variant A                          passed
``t_z_long_period``      109  variant B                          passed
``t_z_top_period``       110  variant B                          passed
9 unit benches           1    their own                          passed
======================== ==== ================================== ========

Four runs had failed in an earlier measurement on intermediate sources,
and each was mended before this one. ``t_z_top_period`` fired the exit
unit's check that a capture buffer is freed within P_MAX cycles, which is
too short for a slot of 255 cycles and 4Q beats, and the check now allows
P_MAX + 16 cycles. ``lb_sync_set`` seed 34 ran out of frames before its new
set reached the far line at a line delay of 1500 cycles, ``lb_pauses``
seed 73 drew a window too narrow to decode its noise case, and the
information source of ``lb_cutoff`` seed 88 dropped TVALID before TREADY.
Those three were faults of the loopback bench, and the simulator's draws
had not reached them.

The M = 256 and M = 8 lines of ``dv/tests.list`` run in ``make test`` but
are not measured here. The loopback runs sample no covergroup, so the bins
come from the other top-level runs.
