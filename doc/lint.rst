==========================================
Deming-LDPC Lint
==========================================

.. Ruled banner: lint.rst : lint and synthesis lint builds

1 Builds
========

``make lint`` runs Verilator (``--lint-only -Wall``) and slang (``-Wextra
-Werror``) on each build below, and checks every file of ``rtl/`` against
verible-verilog-format. ``make elab`` runs the synthesis lint on the same
builds, which refuses latches, combinational loops, undriven and multiply
driven nets, and checks the ports of the Deming-LDPC Interface, sections
2.1 to 2.3, at the build's M. The following table lists the builds that
both targets check.

============= ============= ===== ===== ================================
Stem          Top           M     R     Reason
============= ============= ===== ===== ================================
rx-m256       dmg_rx_top    256   2     shipped build of variant B
codec-m256    dmg_codec_top 256   2     shipped build of variant A
rx-m32-r1     dmg_rx_top    32    1     one row processor, variant B
codec-m32-r1  dmg_codec_top 32    1     one row processor, variant A
============= ============= ===== ===== ================================

``LINT_M``, ``ELAB_M``, ``LINT_R1_M`` and ``ELAB_R1_M`` on the make line
add builds, for example ``make lint LINT_M="256 32 8"``.

2 Generate Branches
===================

A build is kept when it reaches a generate branch that no other kept build
reaches. The branches were compared on the AST that slang writes with
``--ast-json`` for each of the ten builds of commit e93249e (both tops at
M = 256, 32 and 8 with R = 2, and at M = 256 and 32 with R = 1), by
``dv/scripts/dmg_branches.py``. The script collects, for every module, the
generate blocks that are taken and the instances below them. Loop
iterations are merged, so loop counts and widths do not count as a
difference, and a loop of no iteration is listed apart. No generate
condition of ``rtl/`` depends on M, and the only conditional compilation is
``ifndef SYNTHESIS``. The following table gives the groups found, in which
every build reaches the same branches.

================================= ================================================
Builds with the same branches     Branches that set the group apart
================================= ================================================
rx at M = 256, 32 and 8, R = 2    ``g_pair``, ``g_pair_request``, ``g_pair_frame``
                                  and ``g_pair_quiet`` of the delta write-back,
                                  ``g_check_skip_range`` of the register events,
                                  ``g_check_pair`` of the sequencer
rx at M = 256 and 32, R = 1       ``g_single`` of the delta write-back
codec at M = 256, 32 and 8, R = 2 as rx at R = 2, with ``g_encoder`` and the
                                  hard-decision branches of the exit in place of
                                  the soft-output ones
codec at M = 256 and 32, R = 1    as codec at R = 2, with ``g_single``
================================= ================================================

The builds at M = 32 and 8 with R = 2 were dropped, because the shipped
build at M = 256 reaches the same branches, and the builds at M = 256 with
R = 1 were dropped, because the build at M = 32 with R = 1 reaches the same
branches in less time. A warning that only a width at another M gives
(a truncation at M = 8, for example) is no longer looked for. The
simulations at M = 32 and 8 and the proofs at M = 8 still build those
widths, but they do not lint them.

The comparison is run again after a change of a generate condition or of
the package's derived parameters, with the commands below, where each
``--ast-json`` file is written once for each build.

.. code-block:: sh

   slang -q --top dmg_rx_top -DDMG_M=8 -f rtl/dmg_rx.f --ast-json rx-m8.json
   python3 dv/scripts/dmg_branches.py rx-m256=rx-m256.json rx-m8.json ...

3 Times
=======

The following table gives the time of each lint build of variant B, as the
job time that ``make lint`` recorded in ``build/lint/STEM.time``. The
builds ran two at a time on the eight-core machine while other work kept
it loaded, so the figures are longer than those of an idle machine. The
variant A builds and the synthesis lint builds were not measured.

============= ========== =========
Stem          Time (s)   Kept
============= ========== =========
rx-m256       310        yes
rx-m32        44         no
rx-m8         13         no
rx-m256-r1    164        no
rx-m32-r1     44         yes
============= ========== =========

``make lint`` was measured on the sources of release 1.7 with ``make -j3``
on the eight-core machine at a load average of about 15, beside ``make
mutants`` and proof tasks. The five jobs took 769 s. Each lint build runs
Verilator and then slang in one job, and the table below gives the wall and
processor time of each tool, as ``/usr/bin/time`` reported them around
``VERILATOR`` and ``SLANG``.

============= ======== ================== ================== =====
Stem          Job      Verilator          slang              Kept
============= ======== ================== ================== =====
rx-m256       349 s    346 s (253 s cpu)  3.4 s (2.7 s cpu)  yes
codec-m256    364 s    359 s (254 s cpu)  4.5 s (3.2 s cpu)  yes
rx-m32-r1     25 s     24 s (20 s cpu)    0.7 s (0.3 s cpu)  yes
codec-m32-r1  30 s     30 s (23 s cpu)    0.5 s (0.3 s cpu)  yes
format        1.5 s    none               none               yes
============= ======== ================== ================== =====

Verilator at M = 256 is 97 % of the lint time, and each of these two runs
holds about 2 GB of memory. slang reads the same builds in a few seconds.
No lint build was dropped or changed.
