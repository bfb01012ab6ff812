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
testbench with seed 1, two runs at a time. ``verilator_coverage --write``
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
point lies inside ```ifndef SYNTHESIS`` (``dmg_decoder_core.sv``) reads 0/0
after the exclusions, but it has points before them and passes the rule.

Under ``--coverage-user`` Verilator records every bin of a covergroup as a
point of type ``covergroup``, and the bins of a plain cross as well. Each
bin is counted once by its name (``cg_set.t_by_table.two_x_zero``), with its
hits summed over the runs. Verilator returns 0 from ``get_coverage()`` and
ignores ``binsof``, so the figures that the testbench prints at the end of
a run read 0.0 % and are not used. Cover properties are compiled but not
counted.

The C++ of every build is compiled without optimization
(``OPT_FAST=-O0``), which shortens the builds more than it slows the runs.
In the last measurement, by ``make coverage`` with four jobs on a machine
shared with other jobs, the twelve builds and 77 runs took about 12 minutes. The
loopback testbench is the longest build.

2 Exclusions
============

A point or a bin is left out only by an entry of
``dv/coverage/exclusions``, and every entry states its reason. An entry for
the RTL is anchored on the text of the source line, not on its number. An
entry for a covergroup names the bin, and wildcards are allowed. The entries
below were in force, and no bin was excluded.

=============================================== ====== ===========================================
Entry                                           Points Reason
=============================================== ====== ===========================================
every ```ifndef SYNTHESIS`` region of ``rtl/``  155    assertions and the checker logic that feeds
                                                       only them, outside the netlist
``else`` of the corrected-count group guard in  1      at M = 32 the groups fill every partial
``dmg_exit``                                           sum, so the constant guard never fails
=============================================== ====== ===========================================

3 Results at M = 32
===================

The figures below were measured by ``make coverage`` on the final sources of
release 1.1 (commit ``2065654``), with the ``codec`` lines of ``dv/tests.list`` included. Every
build and every run passed, the line and the branch figures are 100 % after
the exclusions, every file with logic has points, and every bin is hit, so
the target is met. A dash stands for a file without points of that type.

============================= ================= ================= ========
File                          Line              Branch            Excluded
============================= ================= ================= ========
``dmg_check_unit.sv``         21/21, 100.0 %    16/16, 100.0 %    4       
``dmg_code_table.sv``         30/30, 100.0 %    20/20, 100.0 %    7       
``dmg_codec_top.sv``          0/0, −            0/0, −            0       
``dmg_cyclic_shifter.sv``     0/0, −            2/2, 100.0 %      6       
``dmg_decoder_core.sv``       0/0, −            0/0, −            5       
``dmg_delta_writeback.sv``    10/10, 100.0 %    0/0, −            12      
``dmg_enc_input.sv``          32/32, 100.0 %    58/58, 100.0 %    0       
``dmg_encoder.sv``            27/27, 100.0 %    44/44, 100.0 %    0       
``dmg_exit.sv``               9/9, 100.0 %      16/16, 100.0 %    11      
``dmg_exit_syndrome.sv``      56/56, 100.0 %    43/43, 100.0 %    9       
``dmg_llr_store.sv``          9/9, 100.0 %      4/4, 100.0 %      15      
``dmg_msg_store.sv``          3/3, 100.0 %      6/6, 100.0 %      4       
``dmg_pkg.sv``                0/0, −            0/0, −            0       
``dmg_reg_events.sv``         10/10, 100.0 %    16/16, 100.0 %    7       
``dmg_reg_pkg.sv``            0/0, −            0/0, −            0       
``dmg_regfile.sv``            49/49, 100.0 %    42/42, 100.0 %    0       
``dmg_row_processor.sv``      13/13, 100.0 %    16/16, 100.0 %    32      
``dmg_rx_top.sv``             0/0, −            0/0, −            0       
``dmg_sequencer.sv``          25/25, 100.0 %    26/26, 100.0 %    33      
``dmg_shipped_table.svh``     0/0, −            0/0, −            0       
``dmg_slotter.sv``            41/41, 100.0 %    52/52, 100.0 %    11      
**total**                     335/335, 100.0 %  361/361, 100.0 %  156     
total without exclusions      406/406, 100.0 %  440/446, 98.7 %
============================= ================= ================= ========

The encoder's files (``dmg_enc_input.sv`` and ``dmg_encoder.sv``) count
in the totals. ``dmg_codec_top.sv``, ``dmg_rx_top.sv`` and
``dmg_shipped_table.svh`` hold no logic under the rule of section 1, the
functions of the packages (``dmg_pkg.sv`` and ``dmg_reg_pkg.sv``) are not
counted, and every point of ``dmg_decoder_core.sv`` is excluded.

The bins of the covergroups are counted in the table below. The groups
``cg_j``, ``cg_j_edge`` and ``cg_j_change`` and the bin of status code 8
in ``cg_code`` are new in release 1.1.

=========== =========== ========
Group       Bins hit    Excluded
=========== =========== ========
cg_code     10/10       0       
cg_error    10/10       0       
cg_frame    11/11       0       
cg_info     8/8         0       
cg_j        14/14       0       
cg_j_change 14/14       0       
cg_j_edge   20/20       0       
cg_output   12/12       0       
cg_pause    8/8         0       
cg_reset    2/2         0       
cg_set      52/52       0       
**total**   161/161     0       
=========== =========== ========

Nine bins of ``cg_set`` were once left to random draws: the frame length
class of 128 to 511 (``cp_l.long_``) and eight crosses of T with a corner
table. ``t_tables`` now hits them by construction. Its loops apply every T
from 1 to 4 with each of the five table kinds, and its last set has a frame
of L = 128 to 511. The data of its own run holds all 20 bins of
``t_by_table``, every ``cp_t`` and ``cp_table`` bin and ``cp_l.long_``.

4 Runs
======

The runs below fed the figures, and all 77 passed. A failed run adds
no data, and it fails the target even when the figures are met. The unit
benches are control, cyclic shifter, delta write-back, encoder, events,
exit, message store, register file and row processor. Verilator draws other
random values than the simulator, so ``t_codec_random`` with seed 38, which
fails in ``make test`` (known issue K22), passed here.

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
nine unit benches        1    their own                          passed  
======================== ==== ================================== ========

The M = 256 and M = 8 lines of ``dv/tests.list`` run in ``make test`` but
are not measured here. The loopback runs sample no covergroup, so the bins
come from the other 38 top-level runs.
