==========================================
Deming-LDPC Interface
==========================================

.. Ruled banner: interface.rst : ports, registers and concurrent requests

1 Overview
==========

This document gives what is seen at the ports and registers of both shipped
tops. The code, the slot timing and the exact decoder rules are in the
Deming-LDPC Codec Specification, which this document cites by section. All
ports are synchronous to ``clk``. Widths are given at M = 256 and scale with
M as shown. Q = 4Z/M is the number of quarters of the circulant size Z of a
frame (Codec Specification, section 2).

2 Ports
=======

2.1 Common ports
----------------

Both tops have the clock, the reset, the line input, the APB4 slave and the
interrupt.

=================== ===== =============== ==============================================
Port                Dir   Width           Description
=================== ===== =============== ==============================================
clk                 in    1               clock, 96 MHz
rst_n               in    1               asynchronous reset, active low
s_line_tvalid       in    1               line beat valid
s_line_tdata        in    6·LANES (192)   LANES LLRs, lane i in bits 6i+5 to 6i
s_line_tuser        in    2               bit 0 start of frame, bit 1 new set
s_line_tlast        in    1               last sent beat of position L−1
apb_psel            in    1               APB4 select
apb_penable         in    1               APB4 enable
apb_pwrite          in    1               APB4 write
apb_paddr           in    12              byte address, bits 1 to 0 ignored
apb_pwdata          in    32              write data
apb_pstrb           in    4               byte strobes
apb_pprot           in    3               ignored
apb_prdata          out   32              read data
apb_pready          out   1               always 1, no wait states
apb_pslverr         out   1               error response
irq                 out   1               level interrupt, active high
=================== ===== =============== ==============================================

The line input has no TREADY. A beat is taken in every cycle in which
TVALID is high.

2.2 Variant B ports
-------------------

``dmg_rx_top`` adds the soft output.

=================== ===== =============== ==============================================
Port                Dir   Width           Description
=================== ===== =============== ==============================================
m_soft_tvalid       out   1               soft beat valid
m_soft_tdata        out   8·LANES (256)   LANES posteriors, lane i in bits 8i+7 to 8i
m_soft_tuser        out   4               SOF, TAIL, UNSAT, CADENCE (bits 0 to 3)
m_soft_tlast        out   1               last beat of position L−1
=================== ===== =============== ==============================================

2.3 Variant A ports
-------------------

``dmg_codec_top`` adds the hard-decision output, the information input and
the coded output.

=================== ===== =============== ==============================================
Port                Dir   Width           Description
=================== ===== =============== ==============================================
m_hard_tvalid       out   1               hard-decision beat valid
m_hard_tdata        out   M/4 (64)        information bits, lane i in bit i
m_hard_tuser        out   4               SOF, TAIL, UNSAT, CADENCE (bits 0 to 3)
m_hard_tlast        out   1               last beat of position L−1
s_info_tvalid       in    1               information beat valid
s_info_tready       out   1               information beat accepted when both are high
s_info_tdata        in    M/4 (64)        information bits, lane i in bit i
s_info_tlast        in    1               beat Q−1 of position L−J
m_coded_tvalid      out   1               coded beat valid
m_coded_tdata       out   LANES (32)      coded bits, lane i in bit i
m_coded_tuser       out   2               bit 0 start of frame, bit 1 new set
m_coded_tlast       out   1               last sent beat of position L−1
=================== ===== =============== ==============================================

The decoder outputs and the coded output have no TREADY. Their cadence is
given in the Deming-LDPC Codec Specification, sections 4 and 5.

3 Registers
===========

3.1 Access
----------

The APB4 slave has no wait states. A write to a read-only register, an
access to an address not listed below, and bits written above the width of
a field have no effect. Reads of unlisted
addresses return 0 with PSLVERR high, and writes to them or to a read-only
register return PSLVERR high. Writes honour PSTRB byte by byte. An access
completes in the cycle in which PSEL, PENABLE and PREADY are high.

3.2 Register map
----------------

The registers are listed below. Unlisted bits read as 0.

======= =============== ====== ==========================================================================
Offset  Name            Access Fields
======= =============== ====== ==========================================================================
0x000   ID              RO     0x444D4701
0x004   PARAM           RO     bits 15:0 M, 19:16 D, 23:20 W_MAX mod 16, 24 variant (1 = A)
0x008   CTRL            RW     bit 0 DEC_EN (1), bit 1 ENC_EN (1), bit 2 SYNC_SET (0)
0x00C   COMMAND         WO     bit 0 APPLY_DEC, bit 1 APPLY_ENC, reads as 0
0x010   STATUS          RO     see 3.3
0x014   IRQ_STATUS      W1C    see 3.4
0x018   IRQ_ENABLE      RW     same bits as IRQ_STATUS, reset 0
0x01C   VERSION         RO     bits 7:0 minor, 15:8 major, reads 0x00000107 (1.7)
0x020   CFG_W           RW     bits 4:0, reset 8
0x024   CFG_I           RW     bits 3:0, reset 2
0x028   CFG_P           RW     bits 7:0, reset 16
0x02C   CFG_L           RW     bits 9:0, reset 64
0x030   CFG_T           RW     bits 2:0, reset 3
0x034   CFG_J           RW     bits 2:0, reset 4
0x038   CFG_Z           RW     bits log2(M):0, reset M
0x03C   CFG_ES          RW     bit 0 ES, reset 0
0x040   DEC_ACTIVE      RO     applied decoder set: 3:0 W[3:0], 7:4 I, 10:8 T, 11 W[4], 14:12 J, 15 ES, 23:16 P
0x044   DEC_ACTIVE_L    RO     applied decoder set: 9:0 L, 16+log2(M):16 Z
0x048   ENC_ACTIVE      RO     set of the newest encoder frame, as DEC_ACTIVE (variant A)
0x04C   ENC_ACTIVE_L    RO     set of the newest encoder frame, as DEC_ACTIVE_L (variant A)
0x050   CAPABILITY      RO     bits 3:0 R, 12:8 W_MAX, 31:16 M
0x054   CFG_PM          RW     bits 8q+7:8q PM[q] for q = 0 to 3, reset 0
0x058   DEC_ACTIVE_PM   RO     applied decoder set: masks, as CFG_PM
0x05C   ENC_ACTIVE_PM   RO     set of the newest encoder frame: masks, as CFG_PM (variant A)
0x080   CNT_POSITIONS   RC     positions emitted by the decoder
0x084   CNT_CORRECTED   RC     corrected bits, summed over positions
0x088   CNT_UNSAT       RC     unsatisfied checks, summed over exiting row blocks
0x08C   CNT_CADENCE     RC     cadence errors
0x090   CNT_RECON_DROP  RC     frames dropped for a W or P change
0x094   CNT_UNSAT_POS   RC     positions emitted with the UNSAT flag
0x098   CNT_ENC_LATE    RC     information beats encoded as zero (variant A)
0x09C   CNT_ENC_LAST    RC     information TLAST errors (variant A)
0x0A0   CNT_SKIP        RC     row-block issues skipped by early stopping
0x100   TABLE[n]        RW     32 entries at 0x100 + 4n, n = 8e + 2j + c, bits log2(M)−1:0
======= =============== ====== ==========================================================================

VERSION gives the release of the block, major and minor, and reads the same
in both variants.

CAPABILITY gives the build: the number of row processors R (1 or 2), the
largest window W_MAX = 8·R and the circulant size M. Software and
testbenches size their sets from it. PARAM keeps its release 1.0 layout,
so its 4-bit W_MAX field reads 0 in an R = 2 build. W is five bits wide in
every build. DEC_ACTIVE and ENC_ACTIVE keep W[3:0] in bits 3:0 and carry
W[4] in bit 11, so they read as in release 1.2 for every W below 16.
Bit 15 of DEC_ACTIVE is the ES of the applied decoder set, and bit 15 of
ENC_ACTIVE the ES of the newest encoder frame's set, which the encoder
carries with the set but does not use (Codec Specification, section 12).

CFG_PM holds the four puncturing masks, PM[q] in byte q, and writes honour
PSTRB byte by byte like every register. Every bit of a mask is stored and
read back, including bits at and above 2Q, which the datapath ignores
(Codec Specification, section 13.1). DEC_ACTIVE_PM and ENC_ACTIVE_PM read
the masks of their sets as they were written, all 32 bits.

TABLE holds the shadow shift table S[e][j][c] and resets to the shipped
table. The CFG registers and TABLE are the shadow set, and software changes
nothing in the datapath by writing them. Bits above a field's width are
dropped on write. In variant B, APPLY_ENC has no effect, CTRL.ENC_EN,
ENC_PENDING, ENC_ACTIVE, ENC_ACTIVE_L, ENC_ACTIVE_PM and the encoder counters read as 0, and
ENC_CODE reads 15 (NONE). IRQ_ENABLE is fully writable in both variants.

A CTRL write takes effect in the cycle after the access completes.

Counters (RC) are 32 bits and saturate at 2^32−1. A write of any value to a
counter clears it, whatever PSTRB holds. A read leaves it unchanged. When an
increment lands in the same cycle as the clearing write (section 4.6), the
counter then holds just that increment. COMMAND acts only when PSTRB bit 0
is set.

3.3 STATUS
----------

STATUS reports the result of the last APPLY of each side and the decoder
state.

====== ================ =========================================================
Bits   Name             Meaning
====== ================ =========================================================
3:0    DEC_CODE         status code of the last APPLY_DEC (Codec Specification 9.2)
7:4    ENC_CODE         status code of the last APPLY_ENC
8      DEC_PENDING      a decoder set is pending
9      ENC_PENDING      an encoder set is pending
10     DEC_IDLE         the decoder is idle
11     DEC_WAIT         a frame was dropped for a W or P change and the decoder is not yet idle
====== ================ =========================================================

3.4 Interrupts
--------------

``irq`` is high while any bit of IRQ_STATUS & IRQ_ENABLE is set. Each
IRQ_STATUS bit is set by its event and cleared by writing 1 to it. When an
event lands in the same cycle as a write that clears its bit (section 4.6),
the bit stays set.

===== =========== ===================================================
Bit   Name        Set by
===== =========== ===================================================
0     REFUSED     an APPLY_DEC or APPLY_ENC refused
1     CADENCE     a cadence error
2     RECON_DROP  a frame dropped for a W or P change
3     UNSAT       a position emitted with the UNSAT flag
4     ENC_ERR     an information beat late or a TLAST error
5     DEC_TAKE    the decoder took a pending set
===== =========== ===================================================

4 Concurrent Requests
=====================

4.1 APPLY and the start of frame
--------------------------------

The APPLY_DEC check and capture happen in the cycle in which the write to
COMMAND completes, and the set is pending from the next cycle. A start of
frame whose beat is on the line in cycle n takes the newest accepted set
whose APPLY_DEC completed in cycle n or earlier, so a set applied in cycle n
replaces a set that was pending before it. A set whose APPLY_DEC completes
in cycle n+1 or later is not taken by that start of frame and stays pending
for a later one.

4.2 APPLY while a set is pending
--------------------------------

An accepted APPLY replaces the pending set of its side. A refused APPLY
leaves it pending and unchanged.

The decoder holds one pending set. With CTRL.SYNC_SET = 1 a set waits for
the first frame that the far encoder marks for it, which can be a line
delay away, so software must wait for IRQ_STATUS.DEC_TAKE before it writes
the next APPLY_DEC. A second APPLY_DEC before that replaces the first set,
and the marked frame is then decoded with the second. When the marked frame
is dropped because the set changes W or P, the set is claimed and the first
start of frame that finds the decoder idle takes it, marked or not (Codec
Specification, section 8.3).

APPLY_DEC must complete in the cycle in which the marked start of frame is
on the line or earlier (4.1). When that start of frame is lost on the line
or comes before APPLY_DEC completes, the set stays pending and later frames
are decoded with the applied set. Software that sees no DEC_TAKE when it
expects one clears SYNC_SET, and the next accepted start of frame then takes
the set (Codec Specification, section 8.3).

4.3 Shadow writes
-----------------

A shadow write after an APPLY prepares the next APPLY. The APB slave
completes one access at a time, so a shadow write and an APPLY never fall in
one cycle. Writing COMMAND with both APPLY bits applies the same shadow set
to both sides in that cycle, each with its own check and status code.

4.4 Counters and interrupt bits
-------------------------------

A clearing write and an increment that land in one cycle leave the
increment (3.2). A W1C write and a setting event that land in one cycle
leave the bit set (3.4).
Several events in one cycle each increment their own counter. The
corrected-bit and unsatisfied-check counters add the whole count of the
position at once, and CNT_ENC_LATE adds every beat that one cutoff encodes
as zero at once.

4.5 Decoder enable
------------------

A start of frame whose beat is on the line in cycle n sees DEC_EN and
SYNC_SET as written by an access that completed in cycle n or earlier.

With CTRL.DEC_EN = 0 no start of frame is accepted, beats outside an
accepted frame are ignored and not counted, and no reconfiguration drop is
counted. Frames already accepted are decoded and emitted in full, with their
cadence checks.

4.6 Event cycles
----------------

Every change of a register comes from an event with a reference cycle at
the ports, and lands a fixed number of cycles (the delay) after it. A change
that lands in cycle n is held by the register from cycle n on. A read whose
access completes in cycle n returns the register as held in cycle n, so it
includes every change that landed in cycle n or earlier and none that lands
later. ``irq`` in cycle n is high when IRQ_STATUS & IRQ_ENABLE as held in
cycle n is not zero, so it changes in the cycle in which a bit of either
lands.

The reference cycles are these:

- line: the cycle in which the causing beat is on the line input or, for a
  missing beat, the cycle in which that beat was due. Slot cycles are counted
  at the line input (Codec Specification, section 5.1).
- output: the cycle in which the first beat of the position is on the
  decoder output (cycle 0 of its slot, or 2Q for a tail position).
- access: the cycle in which the APB access completes (3.1).
- encoder: the cycle of the cause as the Codec Specification gives it, that
  is the cutoff cycle for late beats (section 11.6), the cycle in which the
  beat is accepted for a TLAST error (11.7), and the cycle in which the first
  information beat of the frame is accepted for a take (11.4).

The events, the changes they make and the delays are listed below. A start
of frame whose beat is on the line in cycle n, for example, clears
DEC_PENDING for a read that completes in cycle n+2 or later.

============================== ========== ================================================= =====
Event                          Reference  Change                                            Delay
============================== ========== ================================================= =====
cadence error                  line       IRQ_STATUS.CADENCE set                            2
cadence error                  line       CNT_CADENCE incremented                           3
start of frame accepted        line       DEC_IDLE cleared                                  2
pending set taken              line       DEC_PENDING cleared, IRQ_STATUS.DEC_TAKE set,     2
                                          DEC_ACTIVE, DEC_ACTIVE_L and DEC_ACTIVE_PM show
                                          the new set
reconfiguration drop           line       IRQ_STATUS.RECON_DROP set, DEC_WAIT set           2
reconfiguration drop           line       CNT_RECON_DROP incremented                        3
decoder becomes idle           line       DEC_IDLE set, DEC_WAIT cleared                    1
position emitted               output     IRQ_STATUS.UNSAT set if the position is flagged   1
position emitted               output     CNT_POSITIONS, CNT_CORRECTED, CNT_UNSAT and       2
                                          CNT_UNSAT_POS add the position's counts
issue skipped                  line       CNT_SKIP adds the row blocks skipped in the       3
                                          issue step (1 or 2)
APPLY_DEC or APPLY_ENC         access     DEC_CODE or ENC_CODE written, DEC_PENDING or      1
                                          ENC_PENDING set if accepted, IRQ_STATUS.REFUSED
                                          set if refused
write to a RW register         access     field written                                     1
write to a counter             access     counter cleared                                   1
W1C write to IRQ_STATUS        access     bits cleared                                      1
late information beats         encoder    IRQ_STATUS.ENC_ERR set                            1
late information beats         encoder    CNT_ENC_LATE adds the late beats                  2
information TLAST error        encoder    IRQ_STATUS.ENC_ERR set                            1
information TLAST error        encoder    CNT_ENC_LAST incremented                          2
encoder takes a pending set    encoder    ENC_PENDING cleared, ENC_ACTIVE, ENC_ACTIVE_L     1
                                          and ENC_ACTIVE_PM show the new set
============================== ========== ================================================= =====

The decoder becomes idle at cycle 0 of slot g_last+W+3 (Codec
Specification, section 5.4), which is its reference cycle. Every start of
frame counted in CNT_RECON_DROP is a reconfiguration drop. DEC_WAIT is set
by the drop of a start of frame that finds a W or P change pending (Codec
Specification, section 8.3), and the further drops while the decoder waits
leave it set.

Changes that land in one cycle combine as follows:

- An increment and a clearing write leave the counter at that increment.
  Increments that landed earlier are cleared.
- A setting event and a W1C write of its bit leave the bit set.
- A take and an accepted APPLY of the same side leave the set of that APPLY
  pending. A take and a refused APPLY leave no set pending.
- A reconfiguration drop and the decoder becoming idle leave DEC_WAIT clear.

4.7 Encoder
-----------

A frame takes the encoder's pending set in the cycle in which its first
information beat is accepted (Codec Specification, section 11.4). An
APPLY_ENC that completes in the cycle before it or earlier is taken, and one
that completes in the same cycle stays pending for the next frame.
ENC_ACTIVE, ENC_ACTIVE_L and ENC_ACTIVE_PM show the set of the newest frame
whose first information beat was accepted. A late beat and a TLAST error in one cycle each count in
their own counter. CTRL.ENC_EN = 0 stops the acceptance of the next frame's
first information beat, with TREADY low, and frames already accepted are
sent in full (Codec Specification, section 11.8).

5 Reset
=======

``rst_n`` is asynchronous and its release must be synchronous to ``clk``.
The block has one clock domain, so a reset always resets the whole block.
While ``rst_n`` is low, no port accepts a transfer: s_info_tready is low,
the line input is ignored and an APB access has no effect and returns
PRDATA 0 and PSLVERR 0. Every output valid and ``irq`` are low. In the first
cycle after the release, the line input accepts a start of frame and the
APB slave accepts a setup phase, so the earliest access served is the one
whose setup phase falls in that cycle. An access phase in the first cycle
after the release, whose setup phase fell in reset, has no effect and
returns PRDATA 0 and PSLVERR 0. After reset every register holds its reset
value, no set is pending, STATUS codes read 15 (NONE) and the decoder is
idle.

