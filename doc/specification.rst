==========================================
Deming-LDPC Codec Specification
==========================================

.. Ruled banner: specification.rst : code, timing and exact decoder rules

1 Design
========

Deming-LDPC encodes and decodes a terminated, periodic time-variant
quasi-cyclic spatially coupled LDPC code built on the (4,8)-regular or,
selected at run time for each frame, the (3,6)-regular protograph, with a
circulant size Z that is also chosen for each frame. The decoder is a windowed layered offset min-sum decoder whose
schedule is the same in every slot, so every position leaves exactly
(W+2)·P cycles after its first beat was due. The block runs on one clock
(``clk``, 96 MHz) with one active-low asynchronous reset (``rst_n``).

Two tops are shipped. Variant A (``dmg_codec_top``) holds the streaming
encoder and a decoder with hard-decision output. Variant B (``dmg_rx_top``)
holds a decoder with 8-bit soft output and no encoder. Both share
``dmg_decoder_core``. Ports and registers are specified in the interface
document (Deming-LDPC Interface, sections 2 and 3).

2 Parameters
============

The design-time parameters below are fixed in ``dmg_pkg``. M is chosen at
build time (256 shipped, 32 for layout, 8 for proofs), and so is the number
of row processors R (2 shipped in both tops, 1 for a smaller build). Every
bus width scales with M. Beat counts scale with the circulant size Z of the
frame and not with M. Software reads R, W_MAX and M from the CAPABILITY
register (Deming-LDPC Interface, section 3.2).

======== ============================================== =========
Name     Meaning                                        Value
======== ============================================== =========
M        circulant size, lanes per column               256
R        row processors                                 2
LANES    LLRs or bits per line beat, M/8                32
W_MAX    largest window, 8·R                            16
NB       position banks, W_MAX + 4                      20
CONTEXTS decoder frame contexts, R + 1                  3
I_MAX    largest iteration count                        8
T_MAX    largest period                                 4
D        issue read to visible write-back, in cycles    5
A        cycle of the first issue of a slot             2
C        commit at cycle C−1 of the next slot           2
X        exit capture cycle                             4
F        issue of a visit to its flags known            6
β        min-sum offset                                 1
======== ============================================== =========

D and β were fixed with the Deming-LDPC Error-Rate Study, which measured
the windowed decoder at D = 4, 5 and 7 and β = 0, 1 and 2. The channel
frames of the testbench use the scale of that study, 2 LSBs per unit of
channel LLR.

The run-time fields form one configuration set. The reset values give a
working decoder without software.

============ ============ ==================================
Field        Range        Reset value
============ ============ ==================================
W            4 to W_MAX   8
I            1 to 8       2
P            8 to 255     16
L            16 to 512    64
T            1 to 4       3
J            3 or 4       4
Z            Q·M/4        M
ES           0 or 1       0
PM[q]        8 bits each  0 (nothing punctured)
S[e][j][c]   0 to Z−1     the shipped T = 3 table
============ ============ ==================================

J selects the protograph of a frame, 4 for the (4,8) protograph and 3 for
the (3,6) protograph. Z is the circulant size of a frame, Q·M/4 with Q = 1
to 4 (64, 128, 192 or 256 at M = 256, 8 to 32 at M = 32 and 2 to 8 at
M = 8). Q is used below as the number of quarters, Q = 4Z/M. ES enables early stopping for the frames decoded with
the set (section 12), and the encoder does not use it. PM[0] to PM[3] are
the puncturing masks of section 13, one for each phase t mod 4 of a
position, and bit n of a mask punctures parity beat n. Only the
entries in use (e < T and j < J) must be below Z. With J = 4 and Z = M every
rule below is that of release 1.0, except the encoder cutoff (section 11.2).

A pass of W row blocks takes N = ⌈W/R⌉ issue steps, and passes are S =
max(N, D) cycles apart. A set fits when all of the following hold:

- (I−1)·S + N ≤ P, so every issue of a slot starts inside the slot.
- (I−1)·S + D ≤ P − 1, so the last issue of a row block in one slot and its
  first issue in the next are at least D cycles apart.
- P ≥ 3Q and P ≥ 2Q + n_max, where n_max is the largest number of parity
  beats that a phase sends (section 13.2), so the line beats of every
  position and the hard-decision beats of a tail position fit in the slot.
  Without puncturing n_max = 2Q and the rule is 4Q ≤ P.

A set that is out of range or does not fit is refused (section 9.2).

3 The Code
==========

A frame holds positions t = 0 to L−1. Position t has an information column
(c = 0) and a parity column (c = 1) of Z bits each. Bit b of a position
(b = 0 to 2Z−1) is information bit b when b < Z and parity bit b−Z
otherwise.

Row block t (t = 0 to L−1) holds Z checks. Check r (r = 0 to Z−1) of row
block t joins, for j = 0 to J−1 and c = 0 to 1 with t−j ≥ 0, bit
(r + p) mod Z of column c of position t−j, where p = S[(t−j) mod T][j][c]. The phase e = (t−j) mod
T is the frame-relative position of the column modulo T, as in the reuse-T
construction of Memory Efficient Quasi-Cyclic Spatially Coupled LDPC Codes
(Section II). A row block has degree 2J. Edges with t−j < 0 are absent, so
the first row blocks of a frame have degree 2, 4 and 6 at J = 4, and 2 and 4
at J = 3. Entries S[e][·][·] with e ≥ T and entries S[e][j][·] with j ≥ J
are unused.

The information columns of the last J−1 positions of a frame, L−J+1 to L−1
(the tail positions), are zero, are not sent, and are pinned in the
decoder. The last information position is L−J, and the rate is
(L−J+1)/(2L). At J = 4 the tail positions are L−3 to L−1.

The encoder solves row block t for the parity column of position t. With σ
the XOR of the 2J−1 other present contributions of row block t (the
information column of t through its circulant and both columns of t−1 to
t−J+1), parity bit k is σ[(k − S[t mod T][0][1]) mod Z]. The encoder history
holds J−1 positions and clears at each frame start.

The shipped table has T = 3 and girth 8 or more at M = 256, as found by the
girth checker (``dv/scripts/dmg_girth.py``). It is the reset value of S
(section 2). Its entries S[e][j][c] at M = 256 are listed below by phase e,
offset j and column c, where c = 0 is the information column and c = 1 the
parity column.

+---------+---------------+---------------+---------------+---------------+
|         | Offset j = 0  | Offset j = 1  | Offset j = 2  | Offset j = 3  |
| Phase e +-------+-------+-------+-------+-------+-------+-------+-------+
|         | c = 0 | c = 1 | c = 0 | c = 1 | c = 0 | c = 1 | c = 0 | c = 1 |
+=========+=======+=======+=======+=======+=======+=======+=======+=======+
| 0       | 227   | 184   | 157   | 97    | 158   | 27    | 208   | 78    |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+
| 1       | 147   | 19    | 103   | 84    | 46    | 112   | 32    | 6     |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+
| 2       | 217   | 17    | 156   | 76    | 211   | 145   | 9     | 251   |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+

At M = 32, the size of the layout and the gate-level runs, the entries are
the following.

+---------+---------------+---------------+---------------+---------------+
|         | Offset j = 0  | Offset j = 1  | Offset j = 2  | Offset j = 3  |
| Phase e +-------+-------+-------+-------+-------+-------+-------+-------+
|         | c = 0 | c = 1 | c = 0 | c = 1 | c = 0 | c = 1 | c = 0 | c = 1 |
+=========+=======+=======+=======+=======+=======+=======+=======+=======+
| 0       | 20    | 0     | 10    | 20    | 2     | 16    | 31    | 20    |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+
| 1       | 26    | 30    | 5     | 2     | 23    | 2     | 6     | 4     |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+
| 2       | 8     | 9     | 30    | 11    | 17    | 6     | 30    | 28    |
+---------+-------+-------+-------+-------+-------+-------+-------+-------+

The entries of phase 3 are unused at T = 3 and reset to 0. Section 3.1
gives the table recommended for J = 3. Both tables are for Z = M. A set with
a smaller Z needs its own table, whose entries in use are below Z (section
9.2), and no table or girth is given here for Z below M.

3.1 Recommended (3,6) table
---------------------------

The table recommended for J = 3 has T = 3 and is the shipped table of
section 3 with its entries j = 3 unused, so J can change between frames
without a new table. At J = 3 the girth checker (``dv/scripts/dmg_girth.py``)
finds girth 10 at M = 256, 8 at M = 32 and 6 at M = 8. The values at the three M are in
``dv/tests/cases/dmg_recommended_j3.svh``, which the same script generates.
A table of T = 1 reaches no more than girth 6 at J = 3 as measured by the
checker's self-test. Every one of 700 random T = 1 tables at M = 8, 32 and
256 had girth 4 or 6, every all-equal T = 1 table at these M had girth 4, and
a search for girth 8 at M = 256 ended at girth 6.

Frames at J = 3 are best decoded with a longer window than the reset set
gives. In a build with two row processors the set W = 16, I = 2 at P = 16 is
recommended for J = 3, because it meets the error-rate target of the
requirements there, 0.11 dB from the flooding sum-product decoder at a BER
of 1e-4 (Deming-LDPC Error-Rate Study), where the reset set misses it.
W = 16 changes the latency to 18·P and needs an idle decoder to take
(section 8.3), so links that mix J = 3 and J = 4 frames run both at
W = 16. A build with one row processor fits no set that meets the target
at J = 3.

4 Stream Formats
================

All streams are AXI4-Stream on ``clk``. A positive LLR means bit 0. The beat
counts of a position depend on Q = 4Z/M of its frame and are listed below
with their values at Z = M.

=================== ======== ======= ============================ ==========================================
Stream              Variant  TREADY  Beat                         Beats per position
=================== ======== ======= ============================ ==========================================
line input          A, B     no      LANES LLRs of 6 bits          2Q + n_s (16), at cycles 0 to 2Q+n_s−1
soft output         B        no      LANES posteriors of 8 bits    2Q + n_s (16), at cycles 0 to 2Q+n_s−1
hard-decision out   A        no      M/4 information bits          Q (4), at cycles 0 to Q−1 of a slot
information input   A        yes     M/4 information bits          Q (4), positions 0 to L−J only
coded output        A        no      LANES coded bits              2Q + n_s (16), at cycles 0 to 2Q+n_s−1
=================== ======== ======= ============================ ==========================================

On the line, soft and coded streams, beats 0 to 2Q−1 carry the information
column and beats 2Q to 4Q−1 the parity column, and lane i of beat n carries
bit n·LANES + i of the position, so parity bit m is on beat 2Q + m div LANES,
which is parity beat m div LANES. Beat n of the information column is sent
at cycle n. The n_s parity beats that the mask of the position's phase
leaves sent (section 13, n_s = 2Q without puncturing) follow back to back in
beat order from cycle 2Q, so without puncturing beat n is sent at cycle n.
On the information and hard-decision streams, lane i of beat n carries
information bit n·(M/4) + i. Lanes Z and above of a column are not sent.

A tail position sends its parity beats only, from cycle 2Q, and cycles 0
to 2Q−1 of its slot stay idle. The decoder outputs of a tail position also
start at cycle 2Q: variant B sends its sent parity beats at cycles 2Q to
2Q+n_s−1, and variant A sends Q all-zero beats at cycles 2Q to 3Q−1. At
Z = M without puncturing these are cycles 8 to 15 and 8 to 11.

Line-input TUSER bit 0 marks the start of frame on beat 0 of position 0, and
bit 1 marks a start of frame that begins a new configuration set (section
8.3). TLAST marks the last sent beat of position L−1 (cycle 2Q+n_s−1 of its
slot, beat 4Q−1 without puncturing), which is a tail position at
either J. The coded output uses exactly the line input's cadence, TUSER and
TLAST, so an encoder output mapped to LLRs is a valid decoder input.

Decoder output TUSER holds four bits, each valid on every beat of the
position:

===== ========= ===========================================================
Bit   Name      Meaning
===== ========= ===========================================================
0     SOF       first beat of position 0 only
1     TAIL      the position is a tail position
2     UNSAT     the syndrome of the exiting row block is not zero
3     CADENCE   a cadence error was found in the position's input slot
===== ========= ===========================================================

Output TLAST is set on the last beat of position L−1 (its last sent parity
beat in variant B, the Q-th beat in variant A).

5 Slot Timing
=============

5.1 Grid
--------

The slot grid counts slots g of P cycles, and cycles of a slot are counted
at the line input port. Position g of the running grid arrives in slot g,
and row block g is the row block whose newest position is g. All cycle
numbers in this section are slot cycles.

In slot g the decoder works on the window of row blocks g−W to g−1. Window
index k (0 to W−1) holds row block g−W+k. The target of slot g is position
g−W. Pass i of a slot has N = ⌈W/R⌉ issue steps m = 0 to N−1, and step m
issues window index R·m + p on row processor p, for every p below R with
R·m + p below W. With R = 2 the two row blocks of a step are a pair, and an
odd W leaves processor 1 idle in the last step of every pass. The events of
slot g are listed below.

=============================================================== =============================
Event                                                           Cycle of slot g
=============================================================== =============================
beats of position g arrive                                      0 to 2Q+n_s−1 (section 4)
position g−1 is committed to bank (g−1) mod NB                  C−1
pass i issues step m (window indices R·m to R·m+R−1)            A + i·S + m, S = max(N, D)
exit capture of target g−W−1                                    X
first output beat of position g−W−2                             0, or 2Q for a tail position
=============================================================== =============================

An issue at cycle c reads the stores as left by every write-back of issues
at cycles c−D and earlier, and by none later. An issue of the last pass may
fall into cycles 0 to A−1 of the next slot, which is allowed because that
slot's first issue is at cycle A. A, C−1 and X are below 8, the smallest P,
so they are cycles of every slot.

The commit of position g at cycle C−1 of slot g+1 is cycle 15+C of slot g
at P = 16, the cycle of release 1.0. Every beat of position g is due by
cycle 2Q+n_s−1 ≤ P−1 of slot g, so the commit takes the whole position for every
P. The slotter stages positions in two buffers used in turn, so position g+1
fills the other buffer and the buffer of g is filled again from slot g+2.
Row block g is first read at cycle A+⌊(W−1)/R⌋ of slot g+1, after the
commit, because C−1 < A. Bank g mod NB last held position g−NB, whose last
write-back comes from row block g−NB+3 at index 0 of slot g−NB+W+3 and is
visible before cycle A of the next slot by the second fit rule, which is
slot g or earlier because NB ≥ W+4. No issue reads a bank before the commit
of its position, and the design carries an assertion of it.

5.2 Bubbles and passes
----------------------

A window index whose row block does not exist is a bubble, and no other
issue moves. A row block exists when its newest position belongs to an
accepted frame. Pass i issues a row block only when i is below the I of the
row block's own frame.

The first issue of row block g is pass 0 at index W−1 of slot g+1 (on
processor (W−1) mod R), and it reads an all-zero message state (a first
visit). Every row block is issued W·I times in all.

5.3 Latency
-----------

The latency reference of a position is the cycle at which its first beat is
due: cycle 0 of its slot, or cycle 2Q for a tail position. The first output
beat of position t comes exactly (W+2)·P cycles after that reference, at
cycle 0 (or 2Q) of slot t+W+2, whatever the noise, whether beats were
missing, and through reconfiguration. Q is that of the position's frame.

The target t = g−W is final after the last write-back of slot g and before
the first write-back of slot g+1 to it. The last write-back of slot g to t
comes from row block t+3 at index 3 in the last pass and is visible at cycle
A+(I−1)·S+⌊3/R⌋+D of slot g, which is at most cycle A+⌊3/R⌋−1 ≤ X of slot
g+1 by the second fit rule. The first write-back of slot g+1 to t is
visible at cycle A+D > X. So cycle X lies between the two for every fitting
set and both R. The exit unit double-buffers its capture, because the
capture of t+1 comes while t is still being sent.

5.4 Idle and frame starts
-------------------------

The decoder is idle when no position is in flight, output beats included.
It leaves reset idle. After the last position g_last of a frame has arrived,
and unless another frame has started, the decoder becomes idle at cycle 0 of
slot g_last+W+3. A start of frame in that cycle finds the decoder idle.

While idle the decoder ignores every beat until a start of frame (a valid
beat with TUSER bit 0). That beat becomes cycle 0 of slot 0 of a new grid,
and beat 0 of position 0.

While not idle the grid runs free. A start of frame is accepted only at
cycle 0 of a slot that follows the previous frame's last position, that is
in slot g_last+1 or later. Frames may be sent back to back.

6 Row Update and Delta Write-back
=================================

6.1 Number formats
------------------

The formats below are exact.

=============== ================================ ===============================
Quantity        Format                           Range
=============== ================================ ===============================
channel LLR     6-bit two's complement           −31 to 31 (−32 enters as −31)
posterior λ     8-bit two's complement           −127 to 127, pinned bits +127
message r       sign and 5-bit magnitude         −31 to 31
delta δ         7-bit two's complement           −62 to 62
=============== ================================ ===============================

6.2 Commit
----------

A committed position holds, for every bit below Z of each column, the
channel LLR sign-extended to 8 bits, with −32 replaced by −31. A missing
beat enters its LANES LLRs as 0. The information column of a tail position
is +127 in lanes 0 to Z−1. Lanes Z to M−1 of both columns are committed as
0. No check, output, syndrome or count reads them, so their later value is
not specified.

6.3 Row update
--------------

An issue of row block t at cycle c does the following for every present
edge e (one per position t−j and column c) and every check lane r below
the Z of the row block's frame. The edge index is e = 2·(position mod 4) + c.
Check lanes Z and above are masked and write no delta.

1. λe is the posterior of bit (r + pe) mod Z of that column, as seen at
   cycle c under the rule of section 5.1.
2. r_old is rebuilt from the message state: magnitude min2 when e = idx and
   min1 otherwise, and the stored sign of e. On a first visit r_old is 0.
3. q = λe − r_old, without saturation. The sign is s = (q < 0) and the
   magnitude is m = min(\|q\|, 31).
4. Over the present edges, min1 is the smallest m, idx is an edge that holds
   it, and min2 is the smallest m of the other present edges.
5. r_new has magnitude max((e = idx ? min2 : min1) − β, 0) and a sign equal
   to the XOR of the s of all other present edges.
6. The message state receives max(min1 − β, 0), max(min2 − β, 0), idx and
   the signs of r_new.
7. δ = r_new − r_old is inverse-shifted back to bit order, so it applies to
   bit (r + pe) mod Z. The new message state is written no later than the
   write-back, so it is visible to every issue at cycle c + D or later.
8. The write-back adds δ to the posterior with saturation to ±127, on the
   value stored when it lands, and the result is visible at cycle c + D.
   Pinned columns keep +127 and absent edges write nothing.

Ties in min1 change no message, because then min1 = min2, so the tie rule of
idx is internal. A message of magnitude 0 is the value 0 whatever its sign.

6.4 Ordering
------------

Write-backs land in issue order, one issue step per cycle, so no update is
lost. A read within D cycles of an update sees the old value. The fit rules
keep two issues of the same row block at least D cycles apart, so a row
block never reads its own message state before its previous update is
written.

The two row blocks of a pair (R = 2) are issued in the same cycle, so both
read the stores as they stand at that cycle and neither sees the other.
Their write-backs land together, D cycles after the issue. A posterior that
both row blocks update (a bit of positions t−2 to t, where t is the newest
position of processor 0's row block) becomes

    sat(sat(λ + δ0) + δ1),

with λ the value stored when the pair lands, δ0 the delta of processor 0
(the older row block) and δ1 that of processor 1, each addition saturating
to ±127. A posterior that one row block alone updates becomes sat(λ + δ) as
with one processor. Each bank is written at most once per cycle, and a
pair's read-modify-write touches up to five banks (positions t−3 to t+1).

6.5 Storage
-----------

The window LLR store holds NB banks of 2M posteriors, with position g in
bank g mod NB. NB is a multiple of 4, so the four positions of a row block
fall in four different bank groups (bank mod 4). The store has one issue
read port and one write-back port of four groups for each row processor.
The check-message store holds W_MAX entries used in turn, one for each row
block in the window, so a row block keeps its entry while it is in the
window. It takes R reads and R writes per cycle, always to different
entries. Both stores are built from flops, with a register and write enable
for every bank or entry and explicit read multiplexers, because every issue
step reads up to five whole banks while the write-back rewrites up to five
others in the same cycle. No SRAM macro is used.

7 Exit and Output
=================

7.1 Capture and hard decisions
------------------------------

At cycle X of slot g+1 the exit unit copies the posteriors of target
t = g−W. The hard decision of a bit is 1 when its posterior is negative.

7.2 Syndrome
------------

The syndrome of the exiting row block t is computed from the hard decisions
emitted for positions t−J+1 to t−1 of the same frame and the hard decisions
of t, over the present edges of row block t, with J and Z of the frame of t.
It covers the Z checks of the row block. The count of
unsatisfied checks (0 to Z) is reported to the counters, and the UNSAT flag
is set on the position's output beats when the count is not zero.

7.3 Corrected bits
------------------

The corrected-bit count of a position is the number of its 2Z bits whose
hard decision differs from the sign of its committed channel value (bit 1
when the committed value is negative). Pinned bits and punctured bits never
count.

7.4 Output
----------

Variant B sends the posteriors of the position's sent beats as beats of
LANES 8-bit values, at the cycles of the line input (section 4): the 2Q
information beats at cycles 0 to 2Q−1 and the n_s sent parity beats in beat
order from cycle 2Q. The posteriors of punctured beats are not sent.
Variant A sends the Z information hard decisions as Q beats of M/4 bits
whatever the masks. A tail position sends only its sent parity beats in
variant B and Q all-zero beats in variant A, starting at cycle 2Q.

8 Frames, Contexts and Reconfiguration
======================================

8.1 Frame contexts
------------------

A frame context holds the table, T, J, Z, L, I, ES and the masks PM. The decoder keeps R+1
contexts and loads them in turn, one at each accepted start of frame. Two
serve a one-processor build, because the window can hold the end of one
frame and the start of the next. With R = 2 a frame of L = 16 at W = 16 lies
wholly inside the span from a position's arrival to its output, so three
frames can be in flight and three contexts are kept. Every
position and issue carries its context tag. A row block never mixes frames,
because edges into the previous frame are absent. Frames of either J and of any Z run
back to back, and the window then holds row blocks of both. W and P are the same for
every position in flight, because they set the latency and the grid.

8.2 Applied set
---------------

The decoder runs on its applied set. Software writes the shadow fields and
then APPLY_DEC. The register file checks the set and, when it is accepted,
captures it as the pending set. An APPLY_DEC while a set is pending replaces
it. A refused set changes neither the pending nor the applied set.

When a start of frame is accepted and a set is pending (and, with SYNC_SET,
the start of frame carries TUSER bit 1 or the set is claimed as in section
8.3), the pending set becomes the applied set and that frame is the first
decoded with it. The frame context is loaded from the applied set at every
accepted start of frame, so a table switch requested in the middle of a
frame takes effect at the next frame boundary.

8.3 Changes of W or P
---------------------

When the pending set changes W or P and the decoder is not idle, a start of
frame that would otherwise be accepted and would take the set (section 8.2)
is dropped with its whole frame and counted as a reconfiguration drop. With
SYNC_SET = 1 an unmarked start of frame does not take the set, so it is
accepted with the applied set and decoded as usual. From then on every beat
is ignored and every further start of frame is counted as a reconfiguration
drop until the decoder is idle. The first start of frame that then finds the
decoder idle with DEC_EN set is accepted and realigns the grid. With
SYNC_SET = 0 it takes the set, and with SYNC_SET = 1 it takes the set under
the claim described below. On a gap-free link every frame that starts
before the decoder is idle is lost. The decoder is idle (W+2)·P cycles after
the first dropped start of frame, with the W and P of the old set, so one
frame is lost only when that frame lasts at least as long. With the decoder
idle, a start of frame that would take the set takes it at once.

The encoder marks the first frame of each new encoder set with TUSER bit 1
on its start of frame. With CTRL.SYNC_SET = 1 the decoder takes a pending set
only at such a start of frame or under a claim, so a far decoder switches on
the first frame coded with the new table whatever the line delay. With
SYNC_SET = 0 (reset) it takes the set at the next accepted start of frame.

With SYNC_SET = 1 a marked start of frame that is dropped as a
reconfiguration drop, at the change or in the wait for idle, claims the
pending set, because the frames that follow it are coded with the new set
and are not marked. While the claim stands, the first start of frame that
finds the decoder idle with DEC_EN set takes the pending set, marked or not,
and realigns the grid exactly as with SYNC_SET = 0. The claim ends at that
start of frame. An APPLY_DEC while the claim stands replaces the pending set
as usual, and the claim then holds for the new set. Clearing SYNC_SET or
DEC_EN while the claim stands does not end it. A reset clears the claim
together with the pending set. No register shows the claim. An unmarked
start of frame, or any start of frame dropped with SYNC_SET = 0, makes no
claim, so when SYNC_SET is set during the wait and no marked start of frame
is dropped, the set waits for a marked start of frame after the decoder is
idle.

With SYNC_SET = 1, APPLY_DEC must complete no later than the cycle in which
the marked start of frame is on the line (Deming-LDPC Interface, section
4.1). When that start of frame is lost on the line or comes earlier, the
set stays pending until the next marked start of frame, and the frames
before it, which are not marked, are decoded with the applied set. Software
that sees no IRQ_STATUS.DEC_TAKE when it expects one clears SYNC_SET, and
the next accepted start of frame takes the set.

8.4 After reset
---------------

After reset both the encoder and the decoder run the reset-value set, and no
set is pending. An APPLY accepted while the decoder is idle takes effect at
the next start of frame, so software that restores another set after a reset
must do so before the line's next start of frame. The encoder binds a set to
a frame with its first information beat (section 11.4), so software that
restores another encoder set after a reset must do so before the information
source sends its first beat.

9 Errors
========

9.1 Cadence errors
------------------

At most one cadence error is counted per cycle. Every cadence error
increments CNT_CADENCE and sets IRQ_STATUS.CADENCE. The cases are these.

=============================================================== =================================================================
Case                                                            Action
=============================================================== =================================================================
expected cycle of a position without a beat                     LLRs enter as 0, error, position flagged
beat at a cycle its slot does not expect (cycles 2Q+n_s to P−1, beat dropped, error, the position of that slot flagged when the
cycles 0 to 2Q−1 of a tail position, a slot without a frame)    slot holds one
start of frame off the grid or inside a frame                   beat dropped (its LLRs enter as 0), error, the position flagged,
                                                                the frame in progress continues
TLAST on an expected beat other than the last sent beat of      error, position flagged, data kept, framing follows L
position L−1, or missing on that beat
beats while idle before a start of frame                        ignored, not counted
start of frame while a W or P change waits for idle             frame dropped and ignored, CNT_RECON_DROP counted (section 8.3)
=============================================================== =================================================================

The cadence flag of a position (output TUSER bit 3) is set when any error
above was counted in its slot. Q and the mask are those of the frame that
holds the slot's position, and a start of frame accepted at cycle 0 of a
slot sets them for that slot. A punctured beat is not expected, so its
cycle raises no error and its LLRs enter as 0 (section 13.3).

9.2 Refused sets
----------------

APPLY_DEC and APPLY_ENC check the shadow set in the order of the status
codes below and report the first rule that fails. A refused set sets
IRQ_STATUS.REFUSED and changes nothing else.

===== =========== =================================================
Code  Name        Rule that failed
===== =========== =================================================
0     OK          none, the set is accepted
1     W_RANGE     4 ≤ W ≤ W_MAX
2     I_RANGE     1 ≤ I ≤ 8
3     P_RANGE     8 ≤ P ≤ 255
4     L_RANGE     16 ≤ L ≤ 512
5     T_RANGE     1 ≤ T ≤ 4
6     FIT_SLOT    (I−1)·S + N ≤ P, N = ⌈W/R⌉
7     FIT_WB      (I−1)·S + D ≤ P − 1
8     J_RANGE     J = 3 or J = 4
9     Z_RANGE     Z = Q·M/4 with Q = 1 to 4
10    SHIFT_RANGE S[e][j][c] < Z for every e < T, j < J and c
11    FIT_BEATS   P ≥ 3Q and P ≥ 2Q + n_max (section 2)
12    PUNCT_ALL   every PM[q] leaves at least one of its 2Q parity beats sent
15    NONE        no APPLY since reset
===== =========== =================================================

10 Reset
========

The block has one clock domain and one reset. Reset clears all control
state and leaves the stores alone. Nothing in them is used before it is
written, because banks are committed before they are read and a first visit
reads a zero message state. While ``rst_n`` is low no port accepts a
transfer: TREADY is low, PREADY is high but the APB slave ignores the access
and returns zero, and the line input is ignored. Every output valid is low
during reset and in the first cycle after it.

After reset the register file holds its reset values with the decoder and
encoder enabled. Positions in flight at reset are lost without output. The
decoder is idle and decoding resumes at the next start of frame, with the
same latency.

11 Encoder
==========

11.1 Overview
-------------

The encoder of variant A takes information beats (M/4 bits each, Q per
position, for positions 0 to L−J) with backpressure and drives the coded
output at exactly the line cadence of section 4. It runs on its own slot
grid, holds up to 8 information beats ahead of the positions it has taken,
and computes each parity column in the slot before the slot that sends it,
because the parity beats start at cycle 2Q, which is too early for the
rotations at Q below 4. Every cycle number in this section is counted at the
coded output port.

11.2 Slot grid
--------------

The encoder grid counts slots of P_E cycles, where P_E is the P of the set
of the frame last started (the reset set after reset). The first cycle after
reset is cycle 0 of encoder slot 0. The grid runs free whether or not a
frame is being sent, and P_E changes only at cycle 0 of the first slot of a
frame whose set has another P.

The cutoff of slot s is cycle P_E−2 of slot s−2, with the P_E of slot
s−2. Every decision that
concerns slot s (whether a frame starts there, and which information beats
of its position are present) is taken from the state at the end of that
cycle, so a beat accepted in the cutoff cycle counts as present and a beat
accepted one cycle later does not.

11.3 Information input
----------------------

An information beat is accepted in every cycle in which ``s_info_tvalid``
and ``s_info_tready`` are both high. The encoder numbers the accepted beats
of a frame in order as beat b (0 to Q−1) of position p (0 to L−J), with the
Q of the frame's set, so each beat keeps its place in the frame, and
information bit n·(M/4) + i of the position is lane i of beat n.

Accepted beats are either stored or discarded. Stored beats wait in a
buffer of 8 beats until the cutoff of their position's slot takes them.
Beats zero filled after an early TLAST are not stored and take no place in
the buffer. A
beat is discarded when the cutoff of its position's slot has already passed
(a late beat, section 11.6) or while excess beats are dropped after a
missing TLAST (section 11.7).

``s_info_tready`` in cycle n depends only on the state left by cycle n−1.
It is high when ``rst_n`` is high and either excess beats are being dropped,
or the buffer holds fewer than 8 beats and the input is not held at a frame
boundary. The input is held while it waits for the first beat of a frame and
CTRL.ENC_EN is 0 or the previous frame has not started yet, so at most one
frame waits for its start while another is sent. TREADY is therefore high in
the first cycle after reset, and it drops to low in the cycle after the
eighth stored beat. A beat taken by a cutoff in cycle c frees its place from
cycle c+1, and a frame started by a cutoff in cycle c releases the input for
the next frame from cycle c+1.

11.4 Frames and sets
--------------------

A frame takes its configuration set when its first information beat (beat
0 of position 0) is accepted, in cycle n. When a set is pending in cycle n
(an APPLY_ENC accepted in cycle n−1 or earlier and not yet taken), the frame
takes it, STATUS.ENC_PENDING clears and ENC_ACTIVE shows the new set;
otherwise the frame keeps the set of the previous frame, which after reset
is the reset set. An APPLY_ENC that completes in cycle n itself stays
pending for the next frame. The frame's L, J and Z fix where its TLAST is
due, and its table, T, J and Z fix its parity and its beats.

Slot s starts a frame when all of the following hold at its cutoff:

- no frame has a position in slot s, because the previous frame's last
  position L−1 was sent in slot s−1 or earlier;
- every beat of position 0 of the next frame is present (stored, or zero
  filled by an early TLAST);
- s ≥ L_R + G, where L_R = 64 is the L of the reset set and G = 19, so
  after reset the encoder leaves at least that many empty slots. A far decoder
  that was in the middle of a frame of at most L_R positions at P = 16 is
  idle when the first frame arrives. A far decoder that runs longer frames or
  a longer P can still be inside its old frame, and then drops the first
  frames as cadence errors until it is idle;
- when the frame's set differs in W or P from the set of the previous frame
  (the reset set after reset), s ≥ g + G + 1, where g is the slot of the
  previous frame's last position (−1 after reset), so G = 19 empty slots at
  the old P come first and a far decoder that takes the same set is idle
  when the frame arrives.

G = 19 is W_MAX + 3 of a two-processor decoder (2·8 + 3), and it is the same
in every build, because the far decoder can be an R = 2 build running
W = 16 while the encoder is an R = 1 build.

Position p of a frame started in slot s is sent in slot s+p, and the frame
ends with position L−1 in slot s+L−1. Frames may run back to back.

11.5 Parity and coded output
----------------------------

At the cutoff of its slot, position p (p ≤ L−J) takes its present beats,
and every beat that is neither stored nor zero filled enters as zero. Its
parity is computed in the slot between the cutoff and the slot that sends
it. The
information column of a tail position (p ≥ L−J+1) is zero. The parity
column of position p follows section 3, with σ the XOR of the 2J−1 other
present contributions of row block p and the history of positions p−1 to
p−J+1 of the same frame, so positions before the frame start are absent.

The coded beats of a slot that holds position p are the following.

========================== =========== =================================================
Beat                       Cycle       Content
========================== =========== =================================================
n = 0 to 2Q−1, p ≤ L−J     n           information bits n·LANES to n·LANES+LANES−1
i = 0 to n_s−1             2Q + i      parity bits b·LANES to b·LANES+LANES−1, where b is
                                       the i-th sent parity beat (section 13.2)
========================== =========== =================================================

The encoder computes every parity beat and sends those that the mask of the
position's phase leaves sent, with the masks of the frame's set. A tail
position sends its parity beats only. TUSER bit 0 is set on beat 0 of
position 0, and bit 1 on the same beat when the frame took a pending set.
TLAST is set on the last sent beat of position L−1. ``m_coded_tvalid`` is low in every
other cycle, and TDATA, TUSER and TLAST are zero while it is low.

11.6 Late beats
---------------

When the cutoff of a started frame's position p (p ≤ L−J) finds some of its
beats missing, each missing beat is encoded as zero and counted in
CNT_ENC_LATE, all in the cutoff cycle, and IRQ_STATUS.ENC_ERR is set. When
such a beat arrives later it is accepted and discarded, and the beats after
it keep their own places. TLAST is honoured on a discarded beat. Position 0
is never late, because a frame starts only once its position 0 is present.

11.7 TLAST
----------

TLAST is due on beat Q−1 of position L−J and ends the frame's input there.
The rules below apply to every accepted beat, whether it is stored or
discarded as late.

- TLAST on an earlier beat ends the frame's input early. The beat itself is
  used as usual, every later beat of the frame is zero filled (present as
  zero, not late), and the next accepted beat is beat 0 of the next frame.
- Beat Q−1 of position L−J without TLAST is used as usual, and every beat
  after it is accepted and dropped up to and including the next beat with
  TLAST. The beat after that is beat 0 of the next frame.

Each case counts once in CNT_ENC_LAST, in the cycle in which the beat
carrying the early TLAST, or beat Q−1 of position L−J without it, is
accepted, and sets IRQ_STATUS.ENC_ERR. The frame is coded with all its L
positions in both cases, so it stays a codeword.

11.8 Enable and reset
---------------------

With CTRL.ENC_EN = 0 the encoder accepts no first beat of a frame, so
``s_info_tready`` is low while the input waits for one. A frame whose first
beat was accepted is received and sent in full. A CTRL write that completes
in cycle m acts on ``s_info_tready`` from cycle m+1 (Deming-LDPC Interface,
section 3.2).

Reset empties the buffer, ends every frame in progress without output,
restarts the grid at slot 0 with P_E = 16 and leaves the input waiting for
the first beat of a frame. Every encoded frame satisfies H·c = 0.

12 Early Stopping
=================

12.1 Flags of a visit
---------------------

Early stopping leaves out the issues of row blocks that have settled, that
is whose checks are satisfied and around which no hard decision is
changing. It is enabled per frame by the field ES of the frame's set, which
travels in the frame context, so frames with ES set and clear can be in the
window together. With ES = 0 in every frame the decoder behaves as in
release 1.3.

Every issue that is not skipped is a visit of its row block. A visit
yields two flags, formed from the values of section 6.3 at the Z of its
frame, whatever the ES of its frame:

- The read flag is unsatisfied when, for some check lane r below Z, the XOR
  over the present edges of the sign bits of λe (bit 7, so 1 for a
  negative posterior) is 1, or when some λe of a present edge is 0 in a
  lane below Z. A pinned column reads +127 and counts as sign 0. A
  posterior of exactly 0 carries no decision, so it makes the row block
  unsatisfied.
- The changed flag is raised when the write-back of the visit changes a
  hard decision or writes a posterior of exactly 0. In every lane below Z
  of every column that the visit writes (present and not pinned), bit 7 of
  the value written is compared with bit 7 of the value stored before the
  write, and the value written is compared with 0. For a posterior that
  both row blocks of a pair update, the value written is
  sat(sat(λ + δ0) + δ1) of section 6.4, so it is compared once, before and
  after both deltas, and the result counts for both row blocks of the pair.

A visit disturbs when its read flag is unsatisfied or its changed flag is
raised. The flags of a visit issued at cycle c are known at cycle c + F,
with F = 6, one cycle after its write-back becomes visible at c + D. Flags
known at cycle k act on the issues at cycles k + 1 and later. The read
flags alone are not enough, because a row update can break a check whose
read signs were satisfied, and the changed flag alone is not enough,
because an unsatisfied check can change only magnitudes (Deming-LDPC
Design Review, rows L7 and L13).

12.2 Settled bits
-----------------

Every row block of the window holds a settled bit. Row block g enters the
window at cycle 0 of slot g+1 with its bit clear, and leaves it at cycle 0
of slot g+W+1. The neighbours of row block b are the row blocks b−3 to b−1
and b+1 to b+3 of the grid that are in the window, of any frame. At J = 4
they are the row blocks that share a position with b, and the rule is
conservative at J = 3 and across a frame boundary.

When the flags of a visit v of row block b, issued at cycle c_v, are known
at cycle k_v = c_v + F, the bits change as follows, rule 1 winning over
rule 2 in the same cycle:

1. If v disturbs, b and every neighbour of b lose their bits.
2. If v does not disturb, b gains its bit, unless a visit u of b or of a
   neighbour of b disturbed with flags known at a cycle k_u such that
   c_v < k_u ≤ k_v. A later visit of b that is still in flight does not
   prevent the gain. If it disturbs, rule 1 clears the bit when its flags
   are known.
3. Otherwise every bit holds, through bubbles, skips, passes and the slide
   of the window at a slot boundary.

Flags known at a cycle at which their row block is no longer in the window
are dropped. They neither set nor clear any bit and do not count as u in
rule 2, so they never reach the row block that takes the same place in the
window, and a first visit always runs. A reset clears every bit. A start of
frame at cycle k that is counted as a reconfiguration drop (section 8.3)
clears every bit as it stands after the flags known at cycle k+1, so the
issues at cycles k+2 and later see it clear, and flags known at k+2 and
later act on the cleared bits as usual. At the start of a new grid the
window is empty.

12.3 Skipped issues
-------------------

An issue of row block b at cycle c is skipped when all of the following
hold:

- the frame of b has ES = 1,
- the settled bit of b is set, after every flag known at cycle c−1 and
  earlier has acted,
- no neighbour of b has a visit issued at a cycle c_u with
  c − F ≤ c_u ≤ c − D, that is whose write-back is visible to the issue
  while its flags are not yet known (Deming-LDPC Design Review, row L10).
  A pair partner is a neighbour, and a neighbour's visit counts here
  whether or not that neighbour is still in the window.

Issues of frames with ES = 0 are never skipped, so at R = 2 one processor
can skip while the other issues in the same step. A first visit is never
skipped, because the bit of a row block is gained only by flags of its own
visits. Skips fall in any pass and in any slot, and with I = 1 a row block
can be skipped in every slot after its first.

A skipped issue is a bubble (section 5.2): it reads neither store, writes
no message and no posterior, yields no flags and moves no other issue. The
row block keeps its message state and posteriors, and its next issue reads
the stores as they stand. Every pipeline register of the shifters, the row
processors, the check units and the write-back loads only with a valid
issue, and the store read selects hold their value through a bubble, so
the datapath does not toggle while it idles. No clock gate is used, so the
clock tree and the registers of the datapath are still clocked.

The commit, the exit capture, the syndrome, the hard decisions, the output
and the (W+2)·P latency are the same as without early stopping. Every
skipped issue counts once in CNT_SKIP (Deming-LDPC Interface, section 3.2).

12.4 Noise-free frames
----------------------

On a noise-free frame no visit disturbs, so a row block settles after its
first visit and every later issue is skipped unless a neighbour's visit is
in the window of the third rule of section 12.3. At the reset set (W = 8,
I = 2, R = 2, P = 16, so N = 4 and S = 5) a row block away from the frame
edges is issued 13 times of 16. It runs both issues of its first slot, at
index W−1 and cycles A+3 and A+8. In its second slot it sits at index 6
and is the pair partner of the newest row block, whose first visit at cycle
A+3 is visible to the pass-1 issue at cycle A+8 while its flags are known
only at A+9, so that issue runs too. Every later issue is skipped, so 13
issues of 16 are skipped, one fewer than the first slot alone would leave.

13 Puncturing
=============

13.1 Masks
----------

Puncturing leaves parity beats of a position unsent, so a frame carries
fewer line beats and a shorter P keeps the information rate at the same
line rate. The configuration set holds four masks PM[0] to PM[3] of 8 bits,
all 0 after reset. Position t of a frame (frame-relative, tail positions
included) uses mask PM[t mod 4], and bit n of the mask set means that
parity beat n (parity bits n·LANES to n·LANES+LANES−1) is punctured. Mask
bits 2Q to 7 are ignored, because a position has 2Q parity beats.
Information beats are never punctured. The masks travel in the frame
context like the rest of the set, so frames with other masks, Z or J run
back to back, and a change of masks needs no idle decoder.

With every mask 0 the block behaves as in release 1.5.

13.2 Sent beats
---------------

The sent parity beats of position t are the parity beats n < 2Q whose bit
is clear in PM[t mod 4], and n_s is their number. The i-th sent parity beat
(counting from 0 in increasing n) is carried at cycle 2Q + i of the
position's slot, on the line input, the coded output and the soft output
alike. A position therefore has beats at cycles 0 to 2Q+n_s−1 (2Q to
2Q+n_s−1 for a tail position) and none after. n_max is the largest n_s of
the four phases.

APPLY refuses a mask that punctures all 2Q parity beats of its phase
(status PUNCT_ALL), so every position sends at least one beat and TLAST
always has a beat to mark. It refuses a P below 3Q or below 2Q + n_max
(status FIT_BEATS). The 3Q term holds the Q hard-decision beats that variant
A sends for a tail position from cycle 2Q of its output slot (Deming-LDPC
Design Review, row L6). Both rules are checked for all four masks, whatever
L. The latency reference of a position stays at cycle 0, or 2Q for a tail
position.

13.3 Decoder
------------

The slotter enters the LLRs of every punctured beat as 0, so the committed
posteriors of its bits are 0 and the row updates give them their values.
A punctured beat raises no cadence error, is not counted as missing and
never moves a beat that follows. A beat at a cycle 2Q+n_s to P−1 is
outside its slot like any other (section 9.1).

A punctured bit is left out of the corrected-bit count (section 7.3). The
syndrome, the hard decisions and the UNSAT flag cover every bit, punctured
or not. Early stopping needs no rule of its own: a punctured bit reads as
a posterior of 0 until a row update moves it, so its row blocks read
unsatisfied and do not settle before it has a decision (section 12.1).

13.4 Encoder
------------

The encoder codes every parity bit of a position in the slot before it is
sent, as in section 11.5, and drops the punctured beats at the output. Its
cutoff, buffer and TREADY rules are unchanged. With a shorter P the slots
come faster, so the information rate rises at the same coded-output
cadence.

13.5 Nested family
------------------

The hardware takes any masks that APPLY accepts. Rate compatibility lies in
the masks that software uses, and the family below is nested, so every
member punctures a superset of the beats of the member before it. It is
built from one sequence of (phase, beat) pairs for each Q. The sequence
runs over rounds r = 0 to Q−1, and in each round over the phases in the
order 0, 2, 1, 3. Phases 0 and 2 take parity beat 2r+1 and phases 1 and 3
take parity beat 2r. Member m (m = 0 to 4) punctures the first m·Q pairs of
the sequence, so member 4 punctures half of the parity beats of every
phase. The masks of each member at Z = M and its smallest P by the rules of
section 2 are listed below, with the information bits per sent line bit
at L = 64 and J = 4.

====== ====== ====== ====== ====== ================= ==========================
Member PM[0]  PM[1]  PM[2]  PM[3]  Smallest P, Z = M Rate sent, L = 64, J = 4
====== ====== ====== ====== ====== ================= ==========================
0      0x00   0x00   0x00   0x00   16                0.488
1      0x02   0x01   0x02   0x01   15                0.521
2      0x0A   0x05   0x0A   0x05   14                0.560
3      0x2A   0x15   0x2A   0x15   13                0.604
4      0xAA   0x55   0xAA   0x55   12                0.656
====== ====== ====== ====== ====== ================= ==========================

The smallest P of every member and Z is given in the table below. A window
and iteration count that need more (section 2) raise it.

====== ===== ===== ===== =====
Member Q = 1 Q = 2 Q = 3 Q = 4
====== ===== ===== ===== =====
0      8     8     12    16
1      8     8     12    15
2      8     8     11    14
3      8     8     10    13
4      8     8     9     12
====== ===== ===== ===== =====

Section 3 of the Deming-LDPC Error-Rate Study gives the error rate of
every member.
