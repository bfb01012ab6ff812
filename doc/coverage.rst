==========================================
Deming-LDPC Coverage Results
==========================================

.. Ruled banner: coverage.rst : line, branch and cover point coverage

1 Measurement
=============

``make coverage`` measures three figures with Verilator 5.052 at M = 32:
the line and the branch coverage of the RTL in ``rtl/``, and the bins of
the covergroups listed in the Deming-LDPC Test Plan, section 3. It runs the
selected runs of ``dv/coverage/selected.list`` (section 4), which reach
exactly the points and bins that all runs reach together, and builds only
the testbenches that these runs need, with ``--coverage-line
--coverage-user --assert``. The testbenches are the top-level one
(``dmg_tb_top`` from ``dv/top.f``), the variant A and loopback ones named
below, and the unit testbenches under ``dv/unit/``. A run of a line of
``dv/tests.list`` at M = 32 gets its seed (``+verilator+seed+N``),
``+TEST=NAME`` and its plusargs, and a unit testbench runs with seed 1,
``COV_JOBS`` runs at a time. ``verilator_coverage --write`` merges the data
of the runs that passed into ``build/coverage/merged.dat``, and
``dv/coverage/dmg_coverage.py`` applies the exclusions to the merged data
and sums the figures. The report is written to
``build/coverage/report.txt``, and its first line names the set of runs.

``make coverage-full`` does the same with every line of ``dv/tests.list``
at M = 32 and R = 2 and every unit testbench. It is not part of CI, and it
serves the selection of section 4.

The target is met when all of the following hold:

- every build that a run needs succeeds, and every run passes,
- every entry of ``dv/coverage/selected.list`` names exactly a line of
  ``dv/tests.list`` at M = 32 and R = 2, or a unit testbench of
  ``dv/unit/``, and the file holds at least one entry,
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
instance after a change to the exclusions (``COV_SET=full`` for those of
``make coverage-full``).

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

The C++ of every build is compiled without optimization by default, and
section 5 gives the measured trade against ``-O1``.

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

The figures below were measured by ``make coverage-full`` on the sources
of release 1.6 at commit ``1f9afa2``, in the shipped build with two
row processors (R = 2), on the eight-core machine beside two layouts. The
lines of ``dv/tests.list`` that run at R = 1 are not in these runs. The
line figure is 99.3 % (544 of 548) and the branch figure 99.5 % (553 of
556) after the exclusions, every bin that is not excluded is hit (235 of
235, with the 11 of ``cg_punct`` and ``cg_punct_frame``), and every one of
the 170 runs passed. The selected runs of ``make coverage`` reach the same
figures (section 4.2). A dash stands for a file without points of that
type.

============================= ================= ================= ========
File                          Line              Branch            Excluded
============================= ================= ================= ========
``dmg_check_unit.sv``         27/27, 100.0 %    18/18, 100.0 %    4
``dmg_code_table.sv``         38/38, 100.0 %    32/32, 100.0 %    26
``dmg_codec_top.sv``          0/0, −            0/0, −            0
``dmg_decoder_core.sv``       4/4, 100.0 %      0/0, −            36
``dmg_delta_writeback.sv``    45/49, 91.8 %     34/36, 94.4 %     53
``dmg_enc_input.sv``          33/33, 100.0 %    61/62, 98.4 %     0
``dmg_encoder.sv``            41/41, 100.0 %    68/68, 100.0 %    5
``dmg_exit.sv``               13/13, 100.0 %    24/24, 100.0 %    18
``dmg_exit_syndrome.sv``      52/52, 100.0 %    40/40, 100.0 %    3
``dmg_llr_store.sv``          11/11, 100.0 %    6/6, 100.0 %      21
``dmg_msg_store.sv``          6/6, 100.0 %      8/8, 100.0 %      9
``dmg_pkg.sv``                0/0, −            0/0, −            0
``dmg_qsn_network.sv``        0/0, −            10/10, 100.0 %    0
``dmg_qsn_shifter.sv``        0/0, −            0/0, −            8
``dmg_reg_events.sv``         10/10, 100.0 %    16/16, 100.0 %    7
``dmg_reg_pkg.sv``            0/0, −            0/0, −            0
``dmg_regfile.sv``            129/129, 100.0 %  98/98, 100.0 %    3
``dmg_row_processor.sv``      18/18, 100.0 %    20/20, 100.0 %    50
``dmg_rx_top.sv``             0/0, −            0/0, −            0
``dmg_sequencer.sv``          36/36, 100.0 %    28/28, 100.0 %    39
``dmg_settle.sv``             29/29, 100.0 %    26/26, 100.0 %    7
``dmg_shipped_table.svh``     0/0, −            0/0, −            0
``dmg_slotter.sv``            52/52, 100.0 %    64/64, 100.0 %    13
**total**                     544/548, 99.3 %   553/556, 99.5 %   302
total without exclusions      706/710, 99.4 %   682/696, 98.0 %
============================= ================= ================= ========

The points that no run hit, and the reasons, are given in section 3.1.
The encoder's files count in the totals, and the rules of section 1 on
files without logic, package functions and ```ifndef SYNTHESIS`` regions
are unchanged.

The bins of the covergroups are counted in the table below. The groups
``cg_es`` and ``cg_es_pass`` count the events of early stopping by settled
row blocks: a bit gained, a bit lost to an unsatisfied read, to a changed
flag and to a written 0, a skip refused by the pending term, a step that
skips on one processor and issues on the other in both orders, an entering
row block at W = W_MAX, and a skip in the first, a middle and the last pass
and with I = 1.

============== =========== ========
Group          Bins hit    Excluded
============== =========== ========
cg_code        14/14       0
cg_context     3/3         0
cg_error       10/10       0
cg_es          8/8         0
cg_es_pass     4/4         0
cg_frame       11/11       0
cg_info        8/8         0
cg_j           14/14       0
cg_j_change    14/14       0
cg_j_edge      20/20       0
cg_output      12/12       0
cg_pair        5/5         0
cg_pause       8/8         0
cg_punct       6/6         0
cg_punct_frame 5/5         0
cg_reset       2/2         0
cg_set         52/52       0
cg_wide        3/3         0
cg_z           22/22       2
cg_z_change    14/14       0
**total**      235/235     2
============== =========== ========

3.1 Points without a hit
------------------------

Seven points had no hit in the figures above: four line and two branch
points of the saturating adds of ``dmg_delta_writeback.sv`` and one branch
point of ``dmg_enc_input.sv``.

The points of the saturating adds are every arm of the two functions that
ends in a ``return`` statement, and not only the floor arms. The table
below gives the arm that each point stands for, because Verilator's
comments do not name it.

====== ============= ======= ==========================================
Line   Type          Comment Arm
====== ============= ======= ==========================================
44     line          elsif   single add, sum at or above +128
46     branch        if      single add, sum at or below −128
61     line          elsif   pair, λ + δ0 at or above +128
63     line          elsif   pair, λ + δ0 at or below −128
65     line          elsif   pair, three-term sum at or above +128
67     branch        if      pair, three-term sum at or below −128
====== ============= ======= ==========================================

Verilator 5.052 registers these six points but compiles no increment for
them. In the C++ of the write-back unit testbench build at M = 32, every
other point of the two functions is incremented at 384 places (one for
each inlined call), and these six at none. Each of these arms is compiled
as an assignment of the result and a jump to the end of the function,
with no increment. Only the last test of each chain has a branch point
(lines 46 and 67), and the block point of
each function (lines 41 to 43 and 49, and 55, 57 to 60 and 70) counts
every call, including those that return from an arm. The arms are
therefore reported as unhit whatever the stimulus.

The fault was shown on a small module written for the purpose. It holds
both functions as written and a copy of each with one exit (a result
variable set in every arm and returned at the end), calls them from an
``always_comb`` and drives every operand: 32,768 pairs for the single add
and 4,194,304 triples for the pair. All four functions agree with an
integer reference on every operand. The arms of the functions as written
record 0. The arms of the copies record about two evaluations for each
operand that takes them, because Verilator evaluates the block twice per
step there: 4,289 for the 2,145 pairs below −127 of the single add, and
549,119 for the 274,560 triples that reach the floor arm of the pair.

The arms are reached. The write-back unit testbench (seed 1, M = 32) counts
151,682 lanes saturated high and 138,168 saturated low, and 3,581 pair
lanes ordered past +127 and 3,450 past −127, and it passes with 204,589
checks. Its coverage data also holds the conditional operators inside the
two pair arms at lines 62 and 64, which Verilator does count, and the
operator in the floor arm of the pair records 543,596 evaluations (510,644
then and 32,952 else).
The figures of section 3 count both conditional operators as hit, so the
selected runs of release 1.6 reach the ceiling and the floor arm of the
pair as well.

A scratch copy of ``dmg_delta_writeback.sv`` with both functions in the
one-exit form, not committed, was built into the write-back unit testbench
with the flags of the coverage build. The run at seed 1 printed the same
counts and passed the same 204,589 checks, and the data showed every arm
hit, as the table below gives.

============================================ ============
Arm                                          Evaluations
============================================ ============
single add, at or above +128                 871,016
single add, at or below −128                 753,157
single add, neither                          1,603,475
pair, λ + δ0 at or above +128                604,699
pair, λ + δ0 at or below −128                543,596
pair, three-term sum at or above +128        88,345
pair, three-term sum at or below −128        82,435
pair, none of the four                       1,908,573
============================================ ============

A second scratch copy, with a counter in each arm as written, ran
``t_random`` at seed 3 (a selected run) in the simulator, and every arm of
both functions was taken at least 1,000 times. The simulator draws other
random values than Verilator for the same seed, so this shows that the
test reaches the arms and not what the coverage run draws.

The six points are a fault of the tool, so both functions were rewritten
in the one-exit form, and Verilator now counts every arm. The rewrite was
compared with the functions as written on every operand, all 256
posteriors with every delta, or every pair of deltas, of 7 bits
(4,227,072 cases), and no result differed. The write-back unit testbench
passes at M = 32 and 8 on the rewritten unit.

The ``else`` of the late-beat test of ``dmg_enc_input.sv`` (line 420) is
taken by a beat that is accepted in a cutoff cycle of a started frame and
carries TLAST or is the due beat. Such a beat ends the frame's input and
leaves no beat of the checked position missing. The branch is reachable.
The random pauses of the information driver reached it in release 1.5 and
no longer do at the seeds of release 1.6. ``t_codec_tlast`` now holds the
case directly. It sends a frame whose due beat (beat Q−1 of position L−J,
with TLAST) is held until exactly the cutoff cycle of that position, and a
frame with an early TLAST on a beat of position 2 to L−J−1 held in the same
way. The test checks that each beat was accepted in its cutoff cycle, and
the coded monitor and the counter check expect both beats to be present
and coded, with no late beat counted. Both lines of ``t_codec_tlast`` at
M = 32 (seeds 35 and 36, the latter in the selection) record 6 hits of the
branch in their coverage data, and a line at M = 8 (seed 246) runs the
case in the simulator regression. Seed 36 was already an entry of the
selection, and the selection was not written again after this change of
the testbench.

``make coverage`` of the selected runs, on the sources with this case,
passed with every build and run. It gave ``dmg_enc_input.sv`` 62 of 62
branch points, and the six points of the saturating adds were the only
points without a hit (line 494/498, branch 512/514, bins 235/235). The
totals are lower than those of section 3 because the register file has 79
line and 56 branch points in these sources, against 129 and 98 in the
table.

``make coverage`` in the two-core run of ``.ci/run`` on the final sources
of release 1.7 (commit ``6981e54``, with the claim of a pending set in the
slotter) passed: line 100.0 % (503 of 503), branch 99.8 % (513 of 514) and
bins 235 of 235 after the exclusions, with 294 points excluded. Every
point of ``dmg_delta_writeback.sv`` (53 line, 32 branch) and of
``dmg_enc_input.sv`` (33 line, 62 branch) is hit. The one point without a
hit is the branch of ``dmg_slotter.sv`` line 418 that sets the claim when
a marked start of frame is dropped under SYNC_SET = 1. The runs that drop
such a frame, ``t_sync_claim`` at M = 32 and 8 and the ``lb_sync_set``
lines with ``+CUT=1``, came with the claim and are not in the selection,
which was not generated again, so the figure does not show them (known
issue K29).

4 Runs
======

4.1 Selection
-------------

Most runs of ``make coverage-full`` hit only points and bins that other
runs hit as well, so ``make coverage`` runs a selected subset of them. The
subset is written by ``dv/coverage/dmg_cov_select.py`` into
``dv/coverage/selected.list``, a generated file that is committed and not
edited by hand. One make call remakes it:

- ``make coverage-select`` runs ``make coverage-full``, then writes the
  selection from the data of every run. It fails when the full set fails,
  but it still writes the selection when every run of the full set passed.
- ``make coverage-select-again`` writes the selection again from the data
  of the last ``make coverage-full``.

The selection must be remade after a change to the lines of
``dv/tests.list`` at M = 32, to a testbench or its covergroups (such as
``cg_es_pass`` and ``cg_es``), to the RTL or to the exclusions. An entry
that no longer names a line or a unit testbench fails ``make coverage``, and
a new line of ``dv/tests.list`` runs in the simulator regression alone
until the selection is remade.

The selection covers elements of two kinds, taken from the data of each run
exactly as ``dmg_coverage.py`` reads it: every line and branch point of
``rtl/`` and every covergroup bin that the run hit and that no exclusion
removes, and the presence of every point and bin in the run's data, hit or
not. Covering the presence as well keeps the totals of every figure, the
covergroups present, the files of ``rtl/`` with points and the use of every
exclusion identical to those of the full set. The cost of a run is its
processor time, from the closing line of its log, and the first run of a
testbench also bears the processor time of that build (section 5). A greedy cover then takes, at each step, the run
with the most new elements per second of cost, the cheaper run and then
the smaller name on a tie, until every element of the full set is covered.
A last pass drops every taken run, the dearest first, whose elements the
other taken runs cover. The script compares the figures of both sets and
refuses to write a selection whose elements differ from those of the full
set.

An entry of the selection is ``list`` followed by the words of a line of
``dv/tests.list`` (name, seed, M and every argument, comments removed), or
``unit`` followed by the name of a unit testbench, so an entry does not
depend on line numbers. Above each entry, a comment gives its testbench,
its processor time, the points and bins that it hit first in the order of the
file, and those that no other run of the full set hits.

A unit testbench whose points the top-level runs already hit is not built
by ``make coverage``. Every line of ``dv/tests.list`` and every unit
testbench still runs in ``make test`` on the simulator.

4.2 Selected runs and the regression alone
-------------------------------------------

The selection in force holds 22 runs: three unit testbenches (encoder,
register file and exit), two lines of ``dv/tests.list`` on the variant A
testbench and seventeen on the top-level testbench. It needs the builds of
the top-level, variant A, encoder, register file and exit testbenches, and
no loopback build, because no loopback run hits a point or bin that the
selected runs miss. The header of ``dv/coverage/selected.list`` gives the
figures of both sets, which are identical (line 544/548, branch 553/556,
bins 235/235), and the processor time of the selected runs. It was written
by ``make coverage-select`` from the 170 runs of release 1.6 at commit
``1f9afa2``. The register file changed once more after it (commit
``ff82504``, the beat rules of APPLY counted in the setup phase, with the
same behaviour at the ports), and the selection was not written again for
that change, so the register file's points of the selection come from the
earlier source. ``make coverage`` of the final sources, in the CI run of
the release, gives the figures of those sources.

Every line of ``dv/tests.list`` that is not an entry of the selection runs
in the simulator regression (``make test``) alone: every line at M = 256 or
M = 8, every line with the word ``r1``, every loopback line and the lines at
M = 32 that the selection leaves out. Every unit testbench also runs in
``make test`` at M = 32 and M = 8.

4.3 Failed runs of earlier measurements
---------------------------------------

In the measurement of release 1.5, ``lb_pauses`` seed 194 failed on the
check that a run with ``+ESRANDOM=1`` skips at least one issue, because
Verilator's draw for that seed held no set that skips. The check fails such
a run, and the draw holds one set of every such run to ES = 1 with frames
that can settle (Deming-LDPC Test Plan, section 2), so no random stream can
leave a run without a set that skips.

Four runs had failed in an earlier measurement on intermediate sources,
and each was mended before release 1.4. ``t_z_top_period`` fired the exit
unit's check that a capture buffer is freed within P_MAX cycles, which is
too short for a slot of 255 cycles and 4Q beats, and the check now allows
P_MAX + 16 cycles. ``lb_sync_set`` seed 34 ran out of frames before its new
set reached the far line at a line delay of 1500 cycles, ``lb_pauses``
seed 73 drew a window too narrow to decode its noise case, and the
information source of ``lb_cutoff`` seed 88 dropped TVALID before TREADY.
Those three were faults of the loopback bench, and the simulator's draws
had not reached them. Verilator draws other random values than the
simulator, so a run can fail here and pass in ``make test`` or the other
way round. The loopback runs sample no covergroup, so the bins come from
the other top-level runs.

5 Times
=======

The times below were measured by ``make coverage-full`` on the eight-core
machine with four jobs while other work kept its load average between 5
and 20, so the wall times are two to three times the processor times.
Every build compiles with one job (``-j 1``). A build result gives both its
wall time and its processor time (that of every process that the build
waited for), and every run log closes with Verilator's processor time. The
selection weighs builds and runs by the processor times, which the load
changes less.

=========================== ============ ============== =========================
Testbench                   Wall time    Processor time In ``make coverage``
=========================== ============ ============== =========================
top level (``dmg_tb_top``)  849 s        393 s          yes
variant A                   842 s        389 s          yes
loopback                    1,233 s      932 s          no
unit control                243 s        91 s           no
unit delta write-back       365 s        336 s          no
unit events                 358 s        278 s          no
unit QSN shifter            98 s         72 s           no
unit register file          97 s         76 s           yes
unit row processor          64 s         71 s           no
=========================== ============ ============== =========================

The encoder, exit and message store unit testbenches were not rebuilt in
that measurement, because their builds of an earlier measurement were up
to date, so their processor time reads 0 s and the selection took the
encoder's build as free. Its build took 142 s of wall time under load in
the earlier measurement. The 142 runs took 6,435 s of processor time and
the 18 selected runs 542 s. In the CI run on six cores of the first
selection, the four builds took 694 s and the 17 runs 499 s of processor
time, so ``make coverage`` holds about 20 minutes of one core.

The optimization of the C++ was compared on the top-level testbench, built
three times side by side with the command of the build rule and only
``-MAKEFLAGS`` changed, and each build then ran ``t1_smoke`` (seed 1) and
``t_corners`` (seed 6). The table gives the wall time of each build and the
processor time of each run.

=============================================== ========== ========== ===========
Options                                         Build      t1_smoke   t_corners
=============================================== ========== ========== ===========
``OPT_FAST=-O0``, as before                     1,009 s    12.3 s     96.9 s
``OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0``    1,001 s    11.9 s     106.9 s
``OPT_FAST=-O1``                                1,720 s    3.0 s      24.3 s
=============================================== ========== ========== ===========

``OPT_SLOW`` is empty by default, so the slow code is already compiled
without optimization, and ``OPT_GLOBAL`` applies to the small run-time
library alone. Setting both to ``-O0`` gave no shorter build and a slower
run, so it is not used. ``-O1`` cut the processor time of both runs to a
quarter, and its build took at least 1.7 times as long. That build started
with the other two and ended alone, after the load had fallen, so the ratio
is a lower bound. At about 33 s of processor time per run at ``-O0``,
``-O1`` pays for itself on a testbench whose runs in the selection take
more processor time at ``-O0`` than about four thirds of the extra build
time. The selected runs of each testbench take far less than that (542 s
for all 18, against builds of about 390 s at ``-O0``, which ``-O1`` would
lengthen by at least 270 s each), so every build stays at ``-O0``. ``COV_OPT`` sets the level of every build (``-O0`` by default) and
``COV_OPT_NAME`` that of build NAME (``top``, ``codec``, ``loopback`` or
``unit-NAME``).

``make coverage`` was measured on the sources of release 1.7 with ``make
-j3 coverage`` on the eight-core machine at a load average of about 20, so
the wall times are about twice the processor times. The 27 jobs took
3,553 s, 1,261 s from the first start to the last end. The five builds
took 2,331 s of it and the 22 runs 1,222 s. Verilator's own report splits
each build into the translation to C++ and the C++ build, and the table
below gives both with the processor time of the whole build and of its
selected runs.

============== ====== =========== ========= ========= ======= =========
Build          Wall   Translation C++ build Processor Runs    Processor
                                                      (wall)  of runs
============== ====== =========== ========= ========= ======= =========
top level      833 s  89 s        730 s     417 s     1,017 s 569 s
variant A      814 s  91 s        708 s     415 s     150 s   73 s
unit register  320 s  23 s        294 s     189 s     30 s    13 s
unit exit      291 s  25 s        260 s     102 s     9 s     4 s
unit encoder   74 s   3 s         70 s      57 s      14 s    6 s
============== ====== =========== ========= ========= ======= =========

The C++ build is most of every build. Verilator 5.052 groups the generated
files into one fast and one slow unit at ``-j 1``, so the number of files
costs little, and the run-time library (six files at ``-Os``) is compiled
again in every build. The 17 selected runs of the top-level testbench now
take 569 s of processor time at ``-O0``, more than four thirds of the
extra build time that ``-O1`` was seen to cost (about 360 s), so ``-O1``
for that build alone (``COV_OPT_top=-O1``) may now shorten ``make
coverage``. It was not measured on these sources, and every build stays at
``-O0``.
