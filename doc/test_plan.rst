==========================================
Deming-LDPC Test Plan
==========================================

.. Ruled banner: test_plan.rst : tests, cover points and planned cases

1 Approach
==========

Every top-level test drives ``dmg_rx_top`` from its ports and compares
every output beat, its cycle, TUSER and TLAST, ``irq`` and every APB read
with the reference model (``dv/model``), which was written from the
Deming-LDPC Codec Specification and the Deming-LDPC Interface without the
RTL. A latency checker that does not use the model expects the first beat
of every accepted position exactly (W+2)·P cycles after its reference cycle,
once and in order. A cycle watchdog ends a test that runs past its budget.
The model lands every register change in the cycle given by the
Deming-LDPC Interface, section 4.6, so reads taken while frames are in flight
are compared as exactly as reads of an idle decoder.

The model itself is checked against two independent implementations: its
encoder against the galois H check of ``dv/scripts/dmg_code.py``, and its
windowed decoder against the NumPy port in ``dv/scripts/dmg_ber.py``, bit
for bit on the exited posteriors (``xcheck`` runs of ``make test``).

Unit testbenches with their own behavioural references cover the hardest
units: the row processor with its check units, the cyclic shifter, the
delta write-back with the LLR store, the message store, the exit unit, the
register file and the control path.

2 Top-Level Tests
=================

The tests below run from ``dv/tests.list`` on fixed seeds, mostly at
M = 32, with smoke and target runs at M = 256 and random runs at M = 8.

=============== ===================================================================== ==================
Test            Stimulus                                                              Specification
=============== ===================================================================== ==================
t1_smoke        reset set with T = 1, two codeword frames                             5, 6, 7
t_all_t         T = 1 to 4 with random tables and fitting W, I, P, L                  3, 5
t_random        random fitting sets, noisy frames at several Eb/N0, gaps              5, 6, 8
t_corners       first row blocks and tails, shifts 0 and M−1, equal tables,           5, 6, 7
                saturated and zero LLRs, P = 16 and 17, W = 4 with I = 1,
                L = 16 with W = 8, W = 8 with I = 8, a start of frame while the
                previous frame is in the window
t_target        W = 6, I = 2, P = 16, 64 back-to-back frames of L = 64                5.3
t_cadence       every cadence error of 9.1, also next to a frame boundary             9.1
t_reconfig      APPLY in mid-frame changing the table, I, W or P, gap-free and        8
                with a gap, APPLY in the cycle of a start of frame
t_reset         reset in mid-traffic at the reset set and at a restored set, an       8.4, 10
                access and a start of frame in the first cycle after reset
t_regs          every register, PSTRB, PSLVERR, W1C, counter clears against           Interface 3, 4
                increments, every refusal code, APPLY while pending
t_counters      counters, STATUS and IRQ_STATUS read back to back through cadence     Interface 3, 4.6
                errors, UNSAT positions and reconfiguration drops, clearing and
                W1C writes one cycle before, with and after an event, a start of
                frame in the idle cycle, a drop in the last cycle before idle
t_random_init   the design starts from random flop values                             10
t_sync_set      SYNC_SET with and without the new-set bit, W or P changes             8.2, 8.3
t_dec_enable    DEC_EN cleared with a frame in flight and set again                   Interface 4.5
t_apply_race    APPLY_DEC one cycle before, in and after the start-of-frame cycle,    Interface 4.1, 4.2
                with and without a pending set
t_m8            random fitting sets at M = 8                                          5, 6
=============== ===================================================================== ==================

3 Cover Points
==============

The testbench samples the covergroups listed below. Their figures are
printed at the end of every run.

=========== ==============================================================
Group       Points
=========== ==============================================================
sets        T, W, I, P and L classes, table kind (shipped, random, zero
            and M−1 shifts, all equal), T by table kind
frames      data kind (codeword, noisy, zero, saturated, random), fate
            (accepted, dropped for reconfiguration, ignored), new-set bit
errors      every cadence error kind
outputs     tail, UNSAT and CADENCE flags, first position, tail by UNSAT
resets      reset while idle and under traffic
codes       every APPLY status code
=========== ==============================================================

4 Planned Cases
===============

The cases below belong to the encoder of variant A, which is not built
yet. Their rules are fixed in the Codec Specification, section 11, and
they are listed in the known-issues list until they run.

======= ==================================================================
Case    Test
======= ==================================================================
R3      encoder to decoder round trip with walking-one and random
        information, checked bit by bit against the lane rule
R4      variant A loopback with APPLY_ENC and APPLY_DEC changing W or P,
        with the W_MAX+3 empty slots and one lost frame at most
R5      random pauses of the information source between and inside frames,
        every coded frame checked for H·c = 0 by ``dmg_code.py``
S1      encoder marks the first frame of a new set, far decoder with
        SYNC_SET and a line delay longer than one frame
S2      encoder reset under traffic with L+W_MAX+3 empty slots before its
        first frame, far decoder loses no frame after it
S3      a late information beat discarded, later beats in their own
        places, TLAST honoured on a discarded beat
======= ==================================================================
