# Deming-LDPC

<!-- README.md : overview, build and test of the codec -->

Deming-LDPC is a streaming codec for a terminated, periodic time-variant
quasi-cyclic spatially coupled LDPC code on the (4,8)-regular or, chosen
for each frame, the (3,6)-regular protograph, with a circulant size Z that
is also chosen for each frame.
The decoder is a windowed layered offset min-sum decoder whose schedule is
the same in every slot, so every position leaves exactly (W+2)·P cycles
after its first beat was due. Two row processors (a build parameter R,
2 in both shipped tops) issue the row blocks of the window in pairs, which
doubles the window that fits a slot. Early stopping, set per frame, skips
the row updates of settled row blocks, with the same output timing.
Puncturing masks, also set per frame, leave parity beats unsent, so a
shorter slot carries more information at the same line rate. The encoder
codes each parity column in the slot before the slot that sends it. The block is built for one 96 MHz clock in IHP
SG13G2 (see the measured results for what synthesis meets).

Two tops are shipped on one decoder core. Variant A (`dmg_codec_top`) is
the full codec: the streaming encoder and a decoder that sends hard
decisions. Variant B (`dmg_rx_top`) is receive-only and sends 8-bit
posteriors for an outer soft decoder.

## Block diagram

The decoder path is shared by both tops. Variant A adds the encoder, drawn
below the decoder, and sends hard decisions where variant B sends
posteriors.

```
 apb ◄──► register file ──► irq
            │     ▲
    control │     │ status, counts
            ▼     │
 s_line ──► slotter ────── commit ──────► window LLR store ◄──── delta write-back
            │                              │            │              ▲
 grid, tags │                   issue read │            │ exit read    │ deltas
            ▼                              ▼            │              │
        sequencer ──► code table ──► row processors ×R ─┼──────────────┘
            │             ▲  ▲             ▲  │         │
            │             │  │             │  ▼         │
            │             │  │    check-message store   │
            │             │  │ query                    │
            │             │  └──────── exit unit ◄──────┘
            │ exit target │              ▲   │
            └─────────────┼──────────────┘   ▼
                          │           m_soft (B) or m_hard (A)
                          │ shifts
                          ▼
 s_info ──► buffer ──► encoder ──► m_coded                        (A only)
```

Every rotation of a circulant column, the 16 of each row processor, the 8
of the exit syndrome and the encoder's rotator, is a QSN network: an upper
and a lower shift network and a merge, which rotate lanes 0 to Z−1 by any
shift below Z. The encoder's information buffer holds 8 beats, and one
time-shared rotator computes the parity of a position in the slot before
it is sent.

## Features

- Code tables of period T = 1 to 4, held in flops and applied at a frame
  boundary, with circulants of M = 256 lanes (32 for layout, 8 for proofs).
- Run-time circulant size Z = Q·M/4 (64, 128, 192 or 256 at M = 256), part
  of the frame context, so frames of every size run back to back with no
  idle decoder. A position takes 4Q line, soft and coded beats and Q
  information and hard-decision beats, and every shift in use is below Z.
- Run-time protograph J = 4 (4,8) or J = 3 (3,6), part of the frame context
  like the table, so frames of both run back to back in both directions
  with no idle decoder. The tail positions, the encoder's last information
  position and its TLAST follow J, and the rate is (L−J+1)/(2L). The
  Codec Specification recommends a (3,6) table.
- Run-time window W = 4 to W_MAX = 8·R (16 in the shipped build),
  iterations I = 1 to 8, slot period P = 8 to 255 (at least the 4Q line
  beats of a position) and frame length L = 16 to 512, checked against the
  schedule on APPLY. The reset set is W = 8, I = 2, P = 16, L = 64, J = 4,
  Z = M and the shipped T = 3 table.
- Pair issue with two row processors: each issue step sends two adjacent
  row blocks of the window, which read the stores as they stand and whose
  write-backs land together, processor 0 first. A pass takes ⌈W/2⌉ steps,
  so W = 16 with I = 2 fits the default P = 16. Three frame contexts let
  three frames of L = 16 be in flight at W = 16. A build with R = 1 is the
  one-processor decoder of release 1.2.
- Early stopping (ES, part of the frame context, reset 0) by settled row
  blocks: a row block whose last visit read its checks satisfied and
  changed no hard decision, with no disturbance near it since, keeps a
  settled bit, and its later issues in frames with ES set are skipped as
  bubbles until a visit of it or of a row block one to three positions
  away reads an unsatisfied check, flips a decision or writes a zero. A
  bubble leaves the datapath registers and store selects still. Capture,
  output and latency are unchanged, and CNT_SKIP counts the skipped row
  blocks. On noise-free frames at the reset set 13 of the 16 issues of a
  row block are skipped.
- Rate-compatible puncturing of parity: four masks PM[0] to PM[3] (part of
  the frame context, reset 0) leave parity beats of the positions of each
  phase t mod 4 unsent, tail positions included. Sent parity beats follow
  the information beats back to back, a punctured LLR enters the window as
  0, and the encoder sends only the sent beats. APPLY refuses a mask that
  punctures a whole phase and a P below max(3Q, 2Q plus the most parity
  beats a phase sends), so P falls to 12 at Z = M with half the parity
  punctured. The Codec Specification gives a nested family of masks.
- Line input of 32 six-bit LLRs per cycle without backpressure, with cadence
  errors flagged, counted and kept out of the window.
- Fixed latency of (W+2)·P cycles through noise, missing beats and
  reconfiguration.
- Streaming encoder (variant A): information beats of 64 bits with
  backpressure, an 8-beat buffer, coded output at the line cadence on a
  free-running slot grid, late information beats encoded as zero and
  counted, TLAST errors counted, 19 empty slots before a change of W or P
  in every build, so a far decoder of either build that takes the same set
  loses no frame, and 83 empty slots after reset, so a far decoder that was
  inside a frame of at most 64 positions at P = 16 is idle when the first
  frame arrives (known issue K8 gives the longer frames).
- Separate APPLY_DEC and APPLY_ENC. The encoder marks the first frame of a
  new set, and with SYNC_SET a far decoder takes its pending set at that
  frame whatever the line delay, provided the set was applied before the
  marked frame arrives, or, when that frame is dropped for a change of W
  or P, at the first frame that finds it idle.
- Window LLR store and check-message store built from flops, with no SRAM
  macro.
- APB4 register file with the release in its VERSION register (1.7) and
  the build (R, W_MAX and M) in its CAPABILITY register,
  counters for positions, corrected bits,
  unsatisfied checks, cadence errors, reconfiguration drops, encoder
  errors and skipped row blocks, each changing in a stated cycle, and one level interrupt.

The ports and registers are specified in the Deming-LDPC Interface, and
the code, the slot timing, the decoder and encoder rules in the Deming-LDPC
Codec Specification, both in `doc/`. Known issues are listed in
`doc/known_issues.rst`, and the register header is `sw/dmg_regs.h`.

## Build and test

The checks run from the repository root and write only into `build/`.

| Command     | Checks                                                                   |
|-------------|--------------------------------------------------------------------------|
| `make lint` | Verilator and slang on both tops at M = 256 and, with R = 1, at M = 32 (the builds of `doc/lint.rst`), and every file of `rtl/` against verible-verilog-format |
| `make elab` | synthesis lint of the builds of `make lint`: no latch, combinational loop, undriven or multiply driven net, and the ports of the interface |
| `make test` | unit testbenches, model self-test, script self-tests and `dv/tests.list` (variant B, variant A and loopback runs at R = 2, a named subset at R = 1, every coded frame H-checked) |
| `make coverage` | Verilator coverage at M = 32 and R = 2 of the runs listed in `dv/coverage/selected.list`, which reach the same points as every run: at least 90 % of the lines and branches of `rtl/`, and every cover point bin of the test plan |
| `make coverage-full` | the same coverage over every line of `dv/tests.list` and every unit testbench, outside CI |
| `make coverage-select` | `make coverage-full`, then the selection of `dv/coverage/selected.list` written again from its data, outside CI |
| `make formal` | SymbiYosys proofs at M = 8 of exit order, exactly-once write-back, skipped issues, the sequencer's copy of W (at R = 2 and R = 1), the settled bits and the encoder's beat order and coded grid, one make target for each task of the CI list of `formal/README.rst`, and the equivalence proofs of the mutant table |
| `make formal-full` | every proof task of the sweep, outside CI; every release passes it |
| `make mutants` | the 96 deliberate one-line RTL faults of `dv/mutants`, each against its test or its equivalence proof |
| `make synth` | synthesis of both tops at M = 256, slow corner, 96 MHz, outside CI (`SYNTH_R=1` for one row processor) |
| `make ber`  | BER study of the model against a floating-point sum-product decoder, outside CI |
| `make formal-encoder` | the encoder proof of `make formal` alone |
| `make gls`  | top-level tests on the synthesized netlists of both tops at M = 32, from X, outside CI |
| `make pnr`  | layout of both tops at M = 32 to a routed, filled GDS, setup, hold, recovery and removal at the slow and fast corners, outside CI |
| `make eqcheck` | equivalence of each routed netlist with its RTL, after `make pnr`, outside CI |

CI runs `.ci/run`, which installs the packages that it uses and then runs
`make --keep-going -j$(nproc) coverage test lint elab formal mutants`, so
every simulation, build, proof task and mutant is one job of one pool, with
the longest jobs of each check named first. Each job has a time limit
that starts when the job starts (`TEST_TIMEOUT` for a run, `FORMAL_TIMEOUT`
for a proof task, 1,800 s each), and a job that reaches it is killed with
everything that it started and fails under its name. Simulation runs of one
build share that build: its first run goes before the others, which wait
for it without holding a job, and builds use two threads (Deming-LDPC Test
Plan, section 8). The mutant run takes its equivalence proofs from `make
formal`. Every job writes its start and end to a `.time` file
beside its result, and `.ci/run` ends by printing, for each check, its
number of jobs, the sum of their seconds and the span from its first start
to its last end, and then the whole run's time. The time that CI takes is
given under the measured results below (known issue K30).

`.ci/run` exports a marker variable that every process it starts inherits,
and on its exit, TERM or INT it kills every process whose environment holds
the marker, until none is left. Proof tasks in sessions of their own, runs
under `timeout` and solvers handed to init are found in the same way. This
was tried on a clone with `DMG_CI_JOBS=2` and
`DMG_CI_GOALS="build/formal/writeback/w16_i2.result coverage"` (a variable
that replaces the checks for a trial run). TERM was sent to the process
group of `.ci/run` after 110 s, while the proof task ran in its own session
with its solver in a process group of its own, and a coverage build ran
under `timeout`. Eight seconds later none of the 16 processes that carried
the marker was left. Where `python3`
refuses package installs, or `DMG_CI_VENV=1` is set, it installs NumPy and
galois into a virtual environment under `build/` and runs with that. Every test run
leaves its log under `build/test/`, and `make test` ends with one line that
counts the runs that passed, failed and failed as listed known issues (a
line of `dv/tests.list` marked `known:ID`, which does not fail the target).

The window LLR store and the check-message store are built from flops, not
from IHP SRAM macros, because every issue step reads up to five whole banks
while the write-back rewrites up to five others in the same cycle.

The simulator, the synthesis tool, the router and the equivalence
checker, their versions and the step that each tool runs are described in
`tools/README.rst`, and their commands are in `tools/tools.mk`. The layout
settings are in `syn/layout/`.

## Measured results

Each figure below names the make target that measured it. Targets that are
missed are listed in `doc/known_issues.rst` with their best figure.

| Figure                                   | Setting                         | Result                                   | Target          |
|------------------------------------------|---------------------------------|------------------------------------------|-----------------|
| regression                               | unit, model, script, proof-check, top-level and replay runs at M = 8, 32 and 256, R = 2 and the R = 1 subset, release 1.7 (three loopback and two variant B runs that drop a marked frame, the cutoff-cycle case of the encoder input, and the six early-stopping random runs of `+ESRANDOM=1`, which hold early stopping in at least one set of every run, mixed with set changes, SYNC_SET and the encoder loop, and fail unless the model, or the far model on a link, skipped an issue) | 263 runs passed, 0 failed, no known issue (in `.ci/run` on eight cores, commit 8c2baaa) | `make test` |
| latency of every position, every test    | all runs of `dv/tests.list`     | exactly (W+2)·P, variation 0 cycles      | `make test`     |
| target run                               | W = 6, I = 2, P = 16, L = 64, M = 256 | 64 frames, 4096 positions in order, no slot dropped, latency 128 cycles min and max | `make test` (t_target) |
| target run at the reset set              | W = 8, I = 2, P = 16, L = 64, M = 256 | 64 frames, 4096 positions in order, no slot dropped, latency 160 cycles min and max | `make test` (t_target) |
| slot-drop run at P = 8                   | Z = M/2, W = 8, I = 1, P = 8, M = 32 | 64 frames, no slot dropped, latency 80 cycles for every position | `make test` (t_z_target) |
| slot-drop run at the widest window       | W = 16, I = 2, P = 16, L = 64, M = 32, R = 2 | 64 frames, 4096 positions, no slot dropped, latency 288 cycles min and max | `make test` (t_target) |
| one-processor transmitter into a two-processor receiver | R = 1 encoder, P changed, replayed into R = 2 decoder at W = 16, M = 32 | no frame dropped, every frame against the model; with two empty slots removed the frame is dropped | `make test` (lb_record, lb_replay) |
| bit-exact against the model              | 232 top-level runs (104 variant B, 62 variant A, 66 loopback), R = 2 and 1, J = 3 and 4, every Z, P from 8, masks drawn and the puncturing family, M = 8, 32, 256 | every output beat and its cycle, TUSER, TLAST, TREADY, `irq`, every APB read and, in the early-stopping runs, every issue and skip | `make test`     |
| H·c = 0 of every coded frame             | every variant A and loopback run, at the J and Z of each frame | every frame seen on `m_coded` checked by the galois H builder | `make test`     |
| looped frames against the information    | loopback runs at M = 32         | every frame without UNSAT compared bit for bit with the information sent | `make test` |
| model against NumPy port and galois H    | 14 sets each at M = 32 and 256, five of them with early stopping, J = 3 and 4, Z = M/4 to M | bit-exact, every codeword H·c = 0        | `make test` (xcheck) |
| QSN shifter against a rotation of its own | every Z and shift at M = 8 and 32, 3,000 draws at M = 256, forward and inverse | every lane below Z | `make test` (unit-qsn_shifter) |
| BER gap to flooding sum-product at 1e-4  | reset set, W = 8, I = 2, P = 16, D = 5, L = 64, J = 4, pair issue (R = 2) | 0.32 dB (required 0.5 dB, met); 0.22 dB with one processor | `make ber`      |
| BER gap to flooding sum-product at 1e-4  | W = 16, I = 2, P = 16, L = 64, J = 4, R = 2 | −0.11 dB (met; the reference stops after 50 iterations) | `make ber` |
| BER gap to flooding sum-product at 1e-4  | W = 16, I = 2, P = 16, L = 64, J = 3, R = 2, recommended (3,6) table | 0.11 dB (met), the set the Codec Specification recommends for J = 3 | `make ber` |
| BER gap to flooding sum-product at 1e-4  | reset set, L = 64, J = 3, recommended (3,6) table | 0.82 dB with R = 2 and 0.60 dB with one processor, a miss (required 0.5 dB, known issue K23) | `make ber` |
| BER gap to flooding sum-product at 1e-4  | W = 6, I = 2, P = 16, D = 5, L = 64, J = 4, one processor | 0.75 dB, a miss of that setting (required 0.5 dB, known issue K2), release 1.1 figure | `make ber` |
| BER gap with early stopping, random codewords | reset set, ES = 1, L = 64, J = 4, R = 2, 1,024 frames a point | 0.33 dB (met), 2.3 % of issues skipped at 1e-4 and 4.3 % 1 dB above | `make ber` |
| BER gap with early stopping, random codewords | W = 16, I = 2, ES = 1, J = 4, R = 2, 1,024 frames a point | −0.11 dB (met), 16.1 % skipped at 1e-4 and 29.3 % 1 dB above; fewer than 20 failed frames at the points around the crossing (known issue K31) | `make ber` |
| BER gap with early stopping, random codewords | W = 16, I = 2, ES = 1, J = 3, recommended (3,6) table, R = 2, 1,024 frames a point | 0.13 dB (met), 9.3 % skipped at 1e-4 and 25.9 % 1 dB above | `make ber` |
| BER gap of the puncturing family, random codewords | reset set, J = 4, L = 64, R = 2, members 0 to 4 of the Codec Specification's family (rate 0.488 to 0.656), 1,024 frames a point | 0.31, 0.31, 0.30, 0.22 and 0.09 dB (all met) against a flooding sum-product decoder on the same punctured code | `make ber` |
| BER gap of the puncturing family, random codewords | W = 16, I = 2, J = 4, L = 64, R = 2, members 0 to 4 | −0.13, −0.18, −0.26, −0.35 and −0.52 dB (all met; the reference stops after 50 iterations); 13 points near the crossings hold fewer than 20 failed frames (known issue K31) | `make ber` |
| early stopping on noise-free frames       | reset set, ES = 1, R = 2, both variants | 13 of the 16 issues of every row block away from the frame edges skipped, every issue and skip against the model | `make test` (t_es_clean) |
| random against all-zero codeword         | reset set, ES = 0, J = 4, R = 2 | crossing at 2.195 dB and 2.186 dB, inside the 0.0625 dB step of the study | `make ber` |
| shipped T = 3 table girth                | M = 256, J = 4                  | 8                                        | `dmg_girth.py --shipped` |
| recommended (3,6) table girth            | M = 256, J = 3                  | 10                                       | `dmg_girth.py --shipped` |
| line and branch coverage of `rtl/`       | M = 32, R = 2, the 22 selected runs of `dv/coverage/selected.list`, release 1.7 (commit 6981e54, in `.ci/run`) | 100.0 % (503 of 503) and 99.8 % (513 of 514) after exclusions; every arm of the write-back's saturating adds and the encoder-input branch of release 1.6 are hit; the one missed branch is the claim of a pending set in the slotter, reached only by runs outside the selection (known issue K29) | `make coverage` |
| cover point bins of the test plan        | M = 32, same runs               | 235 of 235 reachable bins hit, among them the 11 of puncturing and the 12 of early stopping, 2 bins that the beat rule refuses excluded | `make coverage` |
| exit order, exactly-once write-back, skipped issues, copy of W | M = 8, R = 2 (W up to 16) and R = 1, ES, the visit flags and the puncturing masks free, sets at J = 3, 4 and J changing, Z = 2 to 8, P = 8, 9 (3Q at Z = 6) and 12 | 54 decoder tasks proved (complete k-induction), 30 to 266 s a task on a loaded machine; 20 of them in CI, the rest in the full sweep | `make formal`, `make formal-full` |
| encoder beat order and coded grid        | M = 8, J = 3, 4 and J changing, Z below M and Z changing, the masks free (per frame in the tasks that change J or Z), P = 9 and 12 | 12 tasks proved (complete k-induction), 5 of them in CI | `make formal`, `make formal-full` |
| settled bits and skips of early stopping | M = 8, W = 4, P = 8, requests, ES, flags and drops free | complete by k-induction at R = 1 and R = 2 (depth 3), row blocks numbered modulo 16 (known issue K33) | `make formal` |
| mutants                                  | 96 one-line faults (deliberate test bugs, each applied to a copy), 6 of them drawn from the lines of puncturing, release 1.7 in `.ci/run` | 87 killed, 7 proved equivalent, 2 waived | `make mutants`  |
| synthesis at 96 MHz, slow corner, variant B | M = 256, R = 2, release 1.7, final sources | 5.23 M cells, 63.1 mm², met by 0.41 ns (layout estimate), every register-file endpoint met; static −0.046 ns at 13 write-back endpoints (total −0.357 ns), a miss after one attempt (known issue K7) | `make synth` |
| synthesis at 96 MHz, slow corner, variant A | M = 256, R = 2, release 1.7, final sources | 5.18 M cells, 62.4 mm², met by 0.25 ns (layout estimate), static +0.144 ns at the worst endpoint, no negative endpoint | `make synth` |
| synthesis at 96 MHz, slow corner, one row processor | M = 256, R = 1, variant B | 2.26 M cells, 29.1 mm², met by 0.02 ns (layout estimate), static +0.50 ns | `make synth SYNTH_R=1` |
| layout at 96 MHz, variant B              | M = 32, R = 2, slow and fast corners, every path from `rst_n` timed, release 1.7 (commit 66684b0) | 663,475 cells, every net routed, 0 DRC, setup +0.418 ns, hold +0.133 ns, recovery +0.418 ns, removal +0.649 ns | `make pnr` |
| layout at 96 MHz, variant A              | M = 32, R = 2, slow and fast corners, every path from `rst_n` timed, release 1.7 (commit 66684b0) | 658,452 cells, every net routed, 0 DRC, setup +1.248 ns, hold +0.164 ns, recovery +1.285 ns, removal +0.634 ns, `rst_n` to `s_info_tready` +1.265 ns setup and +1.527 ns hold | `make pnr` |
| routed netlist against RTL               | both tops, M = 32, R = 2, release 1.7 (commit 66684b0) | equivalent                               | `make eqcheck`  |
| synthesized netlist from X               | both tops, M = 32, R = 2, release 1.7 (commit 66684b0), 11 runs, one at every Z, one at W = 16, two with early stopping and one with puncturing (variant B, the family at P = 12) | every run passes against the model, control outputs known from the first cycle after reset | `make gls` |
| CI on two cores                          | release 1.7, fresh clone of commit 6981e54, empty HOME, `taskset -c 0,1`, nothing else running on the machine | 2,630 s (43.8 minutes), every check passed; job seconds: regression 263 jobs 2,461 s, proofs 36 jobs 1,198 s, coverage 27 jobs 969 s, lint 5 jobs 323 s, mutants 117 jobs 284 s, synthesis lint 4 jobs 7 s (the checks share the two jobs); the checks that were not cut also ran in about half their time of release 1.6, so the machine accounts for much of the fall (known issue K30) | `env -i PATH="$PATH" HOME="$(mktemp -d)" TERM=dumb CI=true taskset -c 0,1 ./.ci/run` |
| CI on the eight-core machine             | release 1.7, fresh clone of commit 8c2baaa, empty HOME, `env -i`, nothing else running on the machine | 784 s (13.1 minutes), every check passed; job seconds: regression 263 jobs 2,954 s, proofs 36 jobs 1,176 s, coverage 27 jobs 790 s, lint 5 jobs 319 s, mutants 117 jobs 372 s, synthesis lint 4 jobs 7 s | `env -i PATH="$PATH" HOME="$(mktemp -d)" TERM=dumb CI=true ./.ci/run` |

Synthesis, layout, coverage and formal details are on their own pages:
`doc/synthesis.rst`, `doc/layout.rst`, `doc/coverage.rst` and
`formal/README.rst`. The release notes of version 1.7 are in
`doc/release_notes.rst`. The design review and its covering tests are in
`doc/design_review.rst`, and the test plan in `doc/test_plan.rst`.
