#!/usr/bin/env python3
# =============================================================================
# dmg_ber.py : decoder models, BER study and model dump check
# =============================================================================

import argparse
import os
import pathlib
import re
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

import dmg_channel
import dmg_code
from dmg_code import COLS, DL, EDGES, J_MAX, J_MIN

# -----------------------------------------------------------------------------
# Decoder defaults and study settings
# -----------------------------------------------------------------------------
WINDOW = 8
ITERATIONS = 2
SLOT = 16
DELAY = 5
ISSUE_A = 2
CAPTURE_X = 4
SETTLE_F = 6
NEIGHBOURS = 3
BETA = 1
PROCESSORS = 1
WINDOW_PER_PROCESSOR = 8

POST_MAX = 127
MAG_MAX = 31

SPA_ITERATIONS = 50
SPA_CLIP = 30.0

STUDY_M = 256
STUDY_L = 64
TARGET_BER = 1e-4
TARGET_GAP_DB = 0.5
SCALE_TIE_DB = 0.05
SEED_BER = 50_501
SEED_SELFTEST = 50_502
SEED_WORDS = 50_503
BATCH = 32
MIN_FRAMES = 32
MAX_FRAMES = 256
WANTED_ERRORS = 100
WANTED_FRAME_ERRORS = 10
PAIR_FRAME_ERRORS = 20      # rows with R = 2
CHUNK_BATCHES = 4
MAX_CHUNKS_PER_ROUND = 6
MAX_EXTENDED_FRAMES = 4096
ABOVE_DB = 1.0              # skipped share is also measured this far above a crossing
ABOVE_BATCHES = 4
BISECTIONS = 2
EXTRA_BISECTIONS = 3
LOWEST_DB = 0.0
HIGHEST_DB = 6.0
STUDY_DELAYS = (4, 7)
STUDY_BETAS = (0, 2)
STUDY_SCALES = (1.5, 3.0, 4.0)
STUDY_SHAPES = ((6, 2), (7, 2), (5, 3))   # (W, I) that fit a slot of 16 cycles
STUDY_PAIR_SHAPES = ((8, 2), (16, 2))      # (W, I) at R = 2 and J = 4
STUDY_PAIR_J3 = ((8, 3), (10, 3), (16, 2)) # (W, I) that R = 2 newly fits at P = 16, J = 3
STUDY_PAIR_BETAS = (0, 1, 2)
STUDY_STOPPING = ((J_MAX, 8, 2, 0), (J_MAX, 8, 2, 1), (J_MAX, 16, 2, 1), (J_MIN, 16, 2, 1))  # (J, W, I, ES) at R = 2
STUDY_MEMBERS = (0, 1, 2, 3, 4)
STUDY_PUNCT_SHAPES = ((8, 2), (16, 2))     # (W, I) at R = 2, J = 4, Z = M
STUDY_ALIGNED = (0xAA, 0xAA, 0xAA, 0xAA)  # member 4 counts, the same beats in every phase
PUNCT_START_DB = 1.25

PHASES = 4
QUARTERS = 4                # Q at Z = M

REPO = pathlib.Path(__file__).resolve().parents[2]
REPORT = REPO / "doc" / "ber_study.rst"


# -----------------------------------------------------------------------------
# Puncturing
# -----------------------------------------------------------------------------
def family_masks(member, quarters=QUARTERS):
    """PM[0] to PM[3] of member m of the nested family (Codec Specification, section 13.5)."""
    sequence = [(phase, 2 * r + (1 if phase in (0, 2) else 0)) for r in range(quarters) for phase in (0, 2, 1, 3)]
    masks = [0] * PHASES
    for phase, beat in sequence[: member * quarters]:
        masks[phase] |= 1 << beat
    return tuple(masks)


def sent_beats(mask, quarters=QUARTERS):
    """Parity beats n < 2Q that a phase with this mask sends."""
    return [n for n in range(2 * quarters) if not (mask >> n) & 1]


def check_masks(masks, quarters, slot):
    """The PUNCT_ALL and FIT_BEATS rules of APPLY (Codec Specification, section 9.2)."""
    counts = [len(sent_beats(mask, quarters)) for mask in masks]
    if len(masks) != PHASES or min(counts) == 0:
        raise ValueError(f"masks {masks} puncture every parity beat of some phase")
    if slot < 3 * quarters or slot < 2 * quarters + max(counts):
        raise ValueError(f"P = {slot} is below 3Q or 2Q + n_max for masks {masks}, Q = {quarters}")


def fits_beats(masks, quarters, slot):
    """check_masks as a truth value, with the P_RANGE floor of 8."""
    try:
        check_masks(masks, quarters, slot)
    except ValueError:
        return False
    return slot >= 8


def punctured_bits(length, z, masks, quarters=QUARTERS):
    """Punctured bits of a frame shaped (L, 2Z), every lane of a punctured parity beat."""
    lanes = z // (2 * quarters)
    beat = np.arange(z) // lanes
    punctured = np.zeros((length, COLS, z), dtype=bool)
    for t in range(length):
        punctured[t, 1] = (masks[t % PHASES] >> beat) & 1 == 1
    return punctured.reshape(length, COLS * z)


def sent_rate(code, masks, quarters=QUARTERS):
    """Information bits per sent bit. A tail position sends its sent parity bits alone."""
    information = (code.length - code.tails) * code.m
    parity = code.length * code.m - int(punctured_bits(code.length, code.m, masks, quarters).sum())
    return information / (information + parity)


def masks_text(masks):
    return "{" + ", ".join(f"0x{mask:02X}" for mask in masks) + "}"


# -----------------------------------------------------------------------------
# Floating-point flooding sum-product decoder
# -----------------------------------------------------------------------------
class FloodingDecoder:
    """Sum-product on the whole frame, tanh rule, pinned bits known, punctured bits at LLR 0.0.

    Messages are held slot-major, edge 2j + c of every check side by side.
    """

    def __init__(self, code, iterations=SPA_ITERATIONS, masks=None, quarters=QUARTERS):
        self.code = code
        self.iterations = iterations
        self.punctured = None
        if masks is not None:
            self.punctured = punctured_bits(code.length, code.m, masks, quarters).reshape(-1)
        slots = code.check_bits.T
        self.present = slots >= 0
        self.gather = np.where(self.present, slots, 0)

        # Edges of every bit, padded with a dummy edge that holds 0
        n_edges = code.n_checks * EDGES
        flat = np.nonzero(self.present.reshape(-1))[0]
        bits = slots.reshape(-1)[flat]
        order = np.argsort(bits, kind="stable")
        counts = np.bincount(bits, minlength=code.n_bits)
        self.bit_edges = np.full((code.n_bits, DL), n_edges)
        slot = np.arange(len(order)) - np.repeat(np.cumsum(counts) - counts, counts)
        self.bit_edges[bits[order], slot] = flat[order]

    def decode(self, llr):
        """llr shaped (frames, n_bits); returns hard decisions of the same shape."""
        code = self.code
        frames = llr.shape[0]
        if self.punctured is not None:
            llr = np.where(self.punctured, 0.0, llr)
        channel = np.where(code.pinned, SPA_CLIP, llr).astype(np.float32)
        decision = np.zeros((frames, code.n_bits), dtype=np.uint8)
        active = np.arange(frames)
        messages = np.zeros((frames, code.n_checks * EDGES + 1), dtype=np.float32)
        tiny = np.float32(1e-7)
        edge = np.float32(1.0 - 1e-7)

        for iteration in range(self.iterations + 1):
            total = channel[active] + messages[:, self.bit_edges].sum(axis=2)
            hard = (total < 0).astype(np.uint8)
            decision[active] = hard
            done = ~code.syndrome_index(hard).any(axis=1)
            if iteration == self.iterations or done.all():
                break
            active = active[~done]
            total = total[~done]
            messages = messages[~done]

            # Check update, product of the other tanh(v / 2)
            incoming = total[:, self.gather] - messages[:, :-1].reshape(len(active), EDGES, code.n_checks)
            half = np.tanh(np.clip(incoming, -SPA_CLIP, SPA_CLIP) * np.float32(0.5))
            half[:, ~self.present] = 1.0
            if self.punctured is None:
                half = np.where(np.abs(half) < tiny, np.copysign(tiny, half), half)
                others = np.clip(np.prod(half, axis=1, keepdims=True) / half, -edge, edge)
            else:
                # A product over two or more zeros is exactly 0. A punctured
                # bit enters at 0.0, and a tiny stand-in in its place would
                # give its checks a sign. Without masks the stand-in is kept,
                # so the rows of section 2 decode as they were measured.
                zero = np.abs(half) < tiny
                safe = np.where(zero, np.float32(1.0), half)
                product = np.prod(safe, axis=1, keepdims=True)
                others_zero = zero.sum(axis=1, keepdims=True) - zero > 0
                others = np.clip(np.where(others_zero, np.float32(0.0), product / safe), -edge, edge)
            update = np.clip(np.float32(2.0) * np.arctanh(others), -SPA_CLIP, SPA_CLIP)
            update[:, ~self.present] = 0.0
            messages[:, :-1] = update.reshape(len(active), -1)
        return decision


# -----------------------------------------------------------------------------
# Fixed-point windowed layered offset min-sum decoder
# -----------------------------------------------------------------------------
class WindowedDecoder:
    """Bit-exact port of the row update, slot timing and early stopping of the specification.

    early_stop is the ES of one frame, or a sequence of ES values of frames
    decoded back to back on one grid (a stream), each frame on the same code.
    With masks (PM[0] to PM[3]) the bits of every punctured parity beat enter
    as LLR 0, whatever the channel holds for them.
    """

    def __init__(self, code, window=WINDOW, iterations=ITERATIONS, slot=SLOT, delay=DELAY, beta=BETA,
                 processors=PROCESSORS, early_stop=0, masks=None, quarters=QUARTERS):
        self.code = code
        self.window = window
        self.iterations = iterations
        self.slot = slot
        self.delay = delay
        self.beta = beta
        self.processors = processors
        if processors not in (1, 2):
            raise ValueError(f"R = {processors} is neither 1 nor 2")
        if window > WINDOW_PER_PROCESSOR * processors:
            raise ValueError(f"W = {window} is above W_MAX = {WINDOW_PER_PROCESSOR * processors} at R = {processors}")
        self.steps = -(-window // processors)
        self.spacing = max(self.steps, delay)
        m, length = code.m, code.length
        if not fits(window, iterations, slot, delay, processors):
            raise ValueError(f"W = {window}, I = {iterations}, D = {delay}, R = {processors} do not fit a slot of {slot} cycles")

        # ES of every frame of the stream
        self.early_stop = tuple(int(v) for v in (early_stop if np.iterable(early_stop) else (early_stop,)))
        if not self.early_stop or any(v not in (0, 1) for v in self.early_stop):
            raise ValueError(f"ES {early_stop} is not 0 or 1 for every frame")
        if any(self.early_stop) and delay > SETTLE_F:
            raise ValueError(f"D = {delay} is above F = {SETTLE_F}, so flags would be known before their write-back")
        self.stream = len(self.early_stop)
        self.total = self.stream * length

        # Punctured bits of the stream, by frame-relative position
        self.punctured = None
        if masks is not None:
            check_masks(masks, quarters, slot)
            self.punctured = np.tile(punctured_bits(length, m, masks, quarters), (self.stream, 1))

        # Read and write index of every row block of the stream: position, column, lane per edge
        lanes = np.arange(m)
        self.rows = []
        for block in range(self.total):
            frame, t = divmod(block, length)
            positions, columns, index, written = [], [], [], []
            for j in range(code.j):
                if t - j < 0:
                    continue
                for c in range(COLS):
                    shift = code.table[(t - j) % code.period][j][c]
                    positions.append(frame * length + t - j)
                    columns.append(c)
                    index.append((lanes + shift) % m)
                    written.append(not (c == 0 and t - j >= length - code.tails))
            self.rows.append(
                (
                    np.array(positions)[:, None],
                    np.array(columns)[:, None],
                    np.array(index),
                    np.array(written),
                )
            )

    def schedule(self):
        """(cycle, slot, pass, [(processor, row block)]) of every issue step with a row block, in issue order."""
        window, processors = self.window, self.processors
        steps = []
        for g in range(1, self.total + window):
            for i in range(self.iterations):
                for step in range(self.steps):
                    rows = []
                    for p in range(processors):
                        k = processors * step + p
                        row = g - window + k
                        if k < window and 0 <= row < self.total:
                            rows.append((p, row))
                    if rows:
                        steps.append((g * self.slot + ISSUE_A + i * self.spacing + step, g, i, rows))
        return steps

    def issues(self):
        """(cycle, slot, [(processor, row block)]) of every issue step with a row block, in issue order.

        A bubble leaves its processor idle and moves no other issue.
        """
        return [(cycle, g, rows) for cycle, g, _, rows in self.schedule()]

    def in_window(self, row, cycle):
        """Row block row is in the window from cycle 0 of slot row + 1 to cycle 0 of slot row + W + 1."""
        return 0 <= row < self.total and (row + 1) * self.slot <= cycle < (row + self.window + 1) * self.slot

    def decode(self, llr, until=None, counts=None, trace=None):
        """llr: 6-bit channel values shaped (frames, stream L, 2M). Returns exit posteriors, same shape.

        With until given, returns the posteriors instead as an issue at that
        cycle reads them. Arrays keep frames as the last axis, so one issue
        works on (edge, lane, frame). counts, a dict, receives the issued and
        skipped row blocks of every frame of the stream, shaped (stream,
        frames). trace, a dict, receives the skipped issues and the flags of
        every visit.
        """
        code = self.code
        m, length = code.m, code.length
        frames = llr.shape[0]
        beta = self.beta
        stopping = any(self.early_stop)
        if self.punctured is not None:
            llr = np.where(self.punctured, 0, llr)

        post = np.maximum(llr, -MAG_MAX).astype(np.int16).reshape(frames, self.total, COLS, m)
        post = np.ascontiguousarray(post.transpose(1, 2, 3, 0))
        for frame in range(self.stream):
            post[(frame + 1) * length - code.tails : (frame + 1) * length, 0] = POST_MAX
        exits = np.zeros_like(post)

        min1 = np.zeros((self.total, m, frames), dtype=np.int16)
        min2 = np.zeros((self.total, m, frames), dtype=np.int16)
        idx = np.zeros((self.total, m, frames), dtype=np.int16)
        sign = np.zeros((self.total, EDGES, m, frames), dtype=bool)
        visited = np.zeros(self.total, dtype=bool)

        issued = np.zeros((self.stream, frames), dtype=np.int64)
        skipped = np.zeros((self.stream, frames), dtype=np.int64)
        none = np.zeros(frames, dtype=bool)
        if trace is not None:
            trace.setdefault("skipped", [])
            trace.setdefault("visits", [])

        # Early-stopping state per row block and frame
        settled = np.zeros((self.total, frames), dtype=bool)
        disturbed = np.full((self.total, frames), -1, dtype=np.int64)  # last kept disturb known on it or a neighbour
        flags = []        # (known, issue cycle, row block, disturbs, visit) in issue order
        visits = {}       # issue cycle: [(row block, visit)]

        pending = []      # (issue cycle, slot, writes of processor 0 first, (row block, visit, unsatisfied) of each)
        captured = 0      # every target of a slot below this is captured

        def capture(g):
            target = g - self.window
            if 0 <= target < self.total:
                exits[target] = post[target]

        def land(upto):
            nonlocal captured
            while pending and pending[0][0] <= upto:
                cycle, g, writes, reads = pending.pop(0)
                while captured < g:
                    capture(captured)
                    captured += 1
                changed = land_step(post, writes, stopping)
                if not stopping:
                    continue
                for (row, visit, unsatisfied), moved in zip(reads, changed):
                    flags.append((cycle + SETTLE_F, cycle, row, unsatisfied | moved, visit))
                    if trace is not None:
                        trace["visits"].append((cycle, row, unsatisfied & visit, moved & visit, visit))

        def settle(upto):
            """Apply every flag known at or before upto, a cycle at a time, clears before gains."""
            while flags and flags[0][0] <= upto:
                known = flags[0][0]
                batch = []
                while flags and flags[0][0] == known:
                    batch.append(flags.pop(0))
                kept = [entry for entry in batch if self.in_window(entry[2], known)]
                for _, _, row, disturbs, visit in kept:
                    hit = disturbs & visit
                    if not hit.any():
                        continue
                    for other in range(row - NEIGHBOURS, row + NEIGHBOURS + 1):
                        if self.in_window(other, known):
                            settled[other] &= ~hit
                            disturbed[other] = np.where(hit, known, disturbed[other])
                for _, cycle, row, disturbs, visit in kept:
                    settled[row] |= visit & ~disturbs & (disturbed[row] <= cycle)

        def in_flight(row, cycle):
            """Frames where a neighbour of row has a visit issued at cycle − F to cycle − D."""
            seen = none
            for issue in range(cycle - SETTLE_F, cycle - self.delay + 1):
                for other, visit in visits.get(issue, ()):
                    if other != row and abs(other - row) <= NEIGHBOURS:
                        seen = seen | visit
            return seen

        for cycle, g, i, rows in self.schedule():
            if until is not None and cycle >= until:
                break
            land(cycle - self.delay)
            if stopping:
                settle(cycle - 1)
                for old in [c for c in visits if c < cycle - SETTLE_F]:
                    del visits[old]

            # Every row block of the step reads the stores before any of them lands
            writes = []
            reads = []
            for processor, row in rows:
                frame = row // length
                skip = settled[row] & ~in_flight(row, cycle) if self.early_stop[frame] else none
                run = ~skip
                issued[frame] += run
                skipped[frame] += skip
                if stopping:
                    visits.setdefault(cycle, []).append((row, run))
                if skip.any() and trace is not None:
                    trace["skipped"].append((cycle, g, processor, row, np.nonzero(skip)[0].tolist()))
                if skip.all():
                    continue
                partial = skip.any()

                positions, columns, index, written = self.rows[row]
                count = len(written)
                edges = np.arange(count, dtype=np.int16)[:, None, None]

                # Posteriors and old messages
                lam = post[positions, columns, index]
                if visited[row]:
                    magnitude = np.where(edges == idx[row], min2[row], min1[row])
                    r_old = np.where(sign[row, :count], -magnitude, magnitude)
                else:
                    r_old = np.zeros_like(lam)
                visited[row] = True

                # Read flag: odd sign parity or a posterior of 0 in some lane
                unsatisfied = none
                if stopping:
                    odd = np.bitwise_xor.reduce(lam < 0, axis=0) | (lam == 0).any(axis=0)
                    unsatisfied = odd.any(axis=0)

                # Row minimum and signs
                q = lam - r_old
                s = q < 0
                mag = np.minimum(np.abs(q), MAG_MAX)
                low1 = mag.min(axis=0)
                first = np.argmax(mag == low1, axis=0).astype(np.int16)
                low2 = np.where(edges == first, MAG_MAX + 1, mag).min(axis=0)
                parity = np.bitwise_xor.reduce(s, axis=0)

                out1 = np.maximum(low1 - beta, 0).astype(np.int16)
                out2 = np.maximum(low2 - beta, 0).astype(np.int16)
                new_sign = s ^ parity
                new_mag = np.where(edges == first, out2, out1)
                r_new = np.where(new_sign, -new_mag, new_mag)
                delta = r_new - r_old

                # A skipped frame keeps its message state and writes a delta of 0
                if partial:
                    out1 = np.where(run, out1, min1[row])
                    out2 = np.where(run, out2, min2[row])
                    first = np.where(run, first, idx[row])
                    new_sign = np.where(run, new_sign, sign[row, :count])
                    delta = np.where(run, delta, 0)
                min1[row], min2[row], idx[row] = out1, out2, first
                sign[row, :count] = new_sign

                # Pinned columns write nothing
                writes.append((positions[written], columns[written], index[written], delta[written]))
                reads.append((row, run, unsatisfied))

            # The step lands D cycles later
            pending.append((cycle, g, writes, reads))

        if counts is not None:
            counts["issued"] = issued
            counts["skipped"] = skipped
        if until is not None:
            land(until - self.delay)
            return post.transpose(3, 0, 1, 2).reshape(frames, self.total, COLS * m)
        land(np.inf)
        while captured <= self.total - 1 + self.window:
            capture(captured)
            captured += 1
        return exits.transpose(3, 0, 1, 2).reshape(frames, self.total, COLS * m)


def fits(window, iterations, slot, delay, processors):
    """Fit rules of a slot, with N = ceil(W / R) steps a pass and S = max(N, D)."""
    steps = -(-window // processors)
    spacing = max(steps, delay)
    return (iterations - 1) * spacing + steps <= slot and (iterations - 1) * spacing + delay <= slot - 1


def pair_only_sets(slot=SLOT, delay=DELAY):
    """(W, I) that fit the slot with two row processors and not with one."""
    return [
        (window, iterations)
        for iterations in range(1, 9)
        for window in range(4, 2 * WINDOW_PER_PROCESSOR + 1)
        if fits(window, iterations, slot, delay, 2) and not (window <= WINDOW_PER_PROCESSOR and fits(window, iterations, slot, delay, 1))
    ]


def land_step(post, writes, flags=False):
    """Write-back of one issue step, processor 0 first, each addition saturating.

    A posterior that both row blocks of a pair update becomes
    sat(sat(λ + δ0) + δ1). Within one row block every index is distinct.
    With flags, returns for every row block of the step, per frame, whether
    a posterior it writes has a sign bit after the whole step that differs
    from before it, or is 0 after it. A pair's shared posterior is compared
    once, and the result counts for both row blocks.
    """
    before = [post[positions, columns, index] for positions, columns, index, _ in writes] if flags else []
    for positions, columns, index, delta in writes:
        if len(delta):
            total = post[positions, columns, index] + delta
            post[positions, columns, index] = np.clip(total, -POST_MAX, POST_MAX)
    if not flags:
        return None
    frames = post.shape[-1]
    changed = []
    for (positions, columns, index, _), old in zip(writes, before):
        new = post[positions, columns, index]
        moved = ((new < 0) != (old < 0)) | (new == 0)
        changed.append(moved.reshape(-1, frames).any(axis=0))
    return changed


def reference_decode(code, llr, window, iterations, slot, delay, beta, processors=PROCESSORS, capture_x=CAPTURE_X,
                     orders=None, early_stop=0, counts=None, visits=None):
    """Cycle-by-cycle scalar model of one frame or stream, for the self-test only.

    Written apart from WindowedDecoder: it steps every cycle, maps each window
    index to its step and processor, captures the target at cycle X as the
    exit unit does, and numbers edges by 2 * (position mod 4) + c. With orders
    given (a dict), it counts the pair write-backs whose result depends on the
    order of the two additions. early_stop is the ES of the frame, or a list
    for frames back to back (llr then holds every position of the stream).
    counts, a dict, receives issued and skipped row blocks of each frame.
    visits, a list, receives (issue cycle, row block, disturbs) of every visit.
    """
    m, length = code.m, code.length
    stops = list(early_stop) if np.iterable(early_stop) else [early_stop]
    total = len(stops) * length
    steps = (window + processors - 1) // processors
    spacing = max(steps, delay)
    post = {}
    for t in range(total):
        for c in range(COLS):
            for b in range(m):
                pinned = c == 0 and t % length >= length - code.tails
                post[t, c, b] = POST_MAX if pinned else max(int(llr[t, c * m + b]), -MAG_MAX)
    state = {}
    writes = []
    exits = np.zeros((total, COLS * m), dtype=np.int64)
    issue_at = {}
    for g in range(1, total + window):
        for i in range(iterations):
            for k in range(window):
                if 0 <= g - window + k < total:
                    cycle = g * slot + ISSUE_A + i * spacing + k // processors
                    issue_at.setdefault(cycle, []).append((k % processors, g - window + k, g, i))
    last = (total + window + 1) * slot + capture_x + 1
    tally = {"issued": [0] * len(stops), "skipped": [0] * len(stops)}

    # Early stopping: visits by (row block, issue cycle), each with its two flags
    unsatisfied = {}
    changed = {}
    issued_at = {}       # issue cycle: row blocks visited
    bits = set()
    clears = {}          # row block: cycles of kept disturbs that cleared it

    def sat(value):
        return min(max(value, -POST_MAX), POST_MAX)

    def inside(row, cycle):
        return 0 <= row < total and row + 1 <= cycle // slot <= row + window

    for cycle in range(last):
        landing = []
        while writes and writes[0][0] <= cycle - delay:
            landing.append(writes.pop(0))
        if orders is not None:
            by_key = {}
            for _, key, delta, _ in landing:
                by_key.setdefault(key, []).append(delta)
            for key, deltas in by_key.items():
                if len(deltas) == 2:
                    first, second = deltas
                    kept = sat(sat(post[key] + first) + second)
                    swapped = sat(sat(post[key] + second) + first)
                    orders["pairs"] = orders.get("pairs", 0) + 1
                    orders["sensitive"] = orders.get("sensitive", 0) + (kept != swapped)

        # Signs before and after every delta of the cycle, which is one step
        before = {key: post[key] < 0 for _, key, _, _ in landing}
        for _, key, delta, _ in landing:
            post[key] = sat(post[key] + delta)
        for _, key, _, owner in landing:
            if (post[key] < 0) != before[key] or post[key] == 0:
                changed[owner] = True

        if cycle % slot == capture_x:
            target = cycle // slot - 1 - window
            if 0 <= target < total:
                for c in range(COLS):
                    for b in range(m):
                        exits[target, c * m + b] = post[target, c, b]

        # Flags known at the cycle before act on this one
        known = cycle - 1
        ready = [row for row in issued_at.get(known - SETTLE_F, []) if inside(row, known)]
        disturbing = [row for row in ready if unsatisfied[row, known - SETTLE_F] or changed.get((row, known - SETTLE_F), False)]
        if visits is not None:
            visits.extend((known - SETTLE_F, row, row in disturbing) for row in issued_at.get(known - SETTLE_F, []))
        for row in disturbing:
            for other in range(row - 3, row + 4):
                if inside(other, known):
                    bits.discard(other)
                    clears.setdefault(other, []).append(known)
        for row in ready:
            if row not in disturbing and not any(known - SETTLE_F < k <= known for k in clears.get(row, [])):
                bits.add(row)

        # Every row block of the cycle reads before any of them writes
        updates = []
        for processor, row, g, i in sorted(issue_at.get(cycle, [])):
            frame, local = divmod(row, length)
            if stops[frame] and row in bits and not any(
                    0 < abs(other - row) <= 3 for back in range(delay, SETTLE_F + 1) for other in issued_at.get(cycle - back, [])):
                tally["skipped"][frame] += 1
                continue
            tally["issued"][frame] += 1
            issued_at.setdefault(cycle, []).append(row)
            unsatisfied[row, cycle] = False
            edges = []
            for j in range(code.j):
                if local - j >= 0:
                    for c in range(COLS):
                        edges.append((2 * ((row - j) % DL) + c, row - j, c, int(code.table[(local - j) % code.period][j][c])))
            for r in range(m):
                stored = state.get((row, r))
                q = {}
                r_old = {}
                odd = False
                for e, position, c, shift in edges:
                    value = post[position, c, (r + shift) % m]
                    odd ^= value < 0
                    if value == 0:
                        unsatisfied[row, cycle] = True
                    if stored is None:
                        r_old[e] = 0
                    else:
                        low1, low2, idx, signs = stored
                        magnitude = low2 if e == idx else low1
                        r_old[e] = -magnitude if signs[e] else magnitude
                    q[e] = value - r_old[e]
                if odd:
                    unsatisfied[row, cycle] = True
                mags = {e: min(abs(v), MAG_MAX) for e, v in q.items()}
                idx = min(mags, key=lambda e: (mags[e], -e))
                low1 = mags[idx]
                low2 = min(v for e, v in mags.items() if e != idx)
                out1, out2 = max(low1 - beta, 0), max(low2 - beta, 0)
                signs = {}
                for e, position, c, shift in edges:
                    negative = sum(q[o] < 0 for o in q if o != e) % 2 == 1
                    magnitude = out2 if e == idx else out1
                    signs[e] = negative
                    r_new = -magnitude if negative else magnitude
                    if not (c == 0 and position % length >= length - code.tails):
                        updates.append((cycle, (position, c, (r + shift) % m), r_new - r_old[e], (row, cycle)))
                state[row, r] = (out1, out2, idx, signs)
        writes.extend(updates)
    if counts is not None:
        counts.update(tally)
    return exits


# -----------------------------------------------------------------------------
# BER measurement
# -----------------------------------------------------------------------------
class Point:
    def __init__(self, wanted=WANTED_FRAME_ERRORS):
        self.wanted = wanted
        self.frames = 0
        self.bits = 0
        self.errors = 0
        self.frame_errors = 0
        self.issued = 0
        self.skipped = 0

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")

    @property
    def settled(self):
        return self.frame_errors >= self.wanted or self.frames >= MAX_EXTENDED_FRAMES

    def add(self, other):
        self.frames += other.frames
        self.bits += other.bits
        self.errors += other.errors
        self.frame_errors += other.frame_errors
        self.issued += other.issued
        self.skipped += other.skipped

    @property
    def skipped_fraction(self):
        """Skipped row blocks over all row blocks due, issued or skipped."""
        due = self.issued + self.skipped
        return self.skipped / due if due else float("nan")


class Config:
    def __init__(self, kind, window=WINDOW, iterations=ITERATIONS, delay=DELAY, beta=BETA, scale=dmg_channel.SCALE, j=J_MAX,
                 table_file=None, processors=PROCESSORS, early_stop=0, random_words=False, masks=None, member=None):
        self.kind = kind
        self.masks = None if masks is None else tuple(masks)
        self.member = member
        self.early_stop = early_stop
        self.random_words = random_words
        self.processors = processors
        self.window = window
        self.iterations = iterations
        self.delay = delay
        self.beta = beta
        self.scale = scale
        self.j = j
        self.table_file = table_file

    @property
    def name(self):
        code = f"J={self.j} "
        if self.masks is not None:
            code += f"PM={masks_text(self.masks)} "
        if self.kind == "spa":
            return code + "sum-product" + (" random" if self.random_words else "")
        pair = f" R={self.processors}" if self.processors != 1 else ""
        stop = f" ES={self.early_stop}" if self.early_stop else ""
        words = " random" if self.random_words else ""
        return code + f"min-sum W={self.window} I={self.iterations} D={self.delay} beta={self.beta} scale={self.scale:g}{pair}{stop}{words}"

    @property
    def punctured_row(self):
        """A row of the punctured-code section, with masks and the rate of the sent bits."""
        return self.masks is not None

    @property
    def stopping_row(self):
        """A row of the early-stopping section, on random codewords."""
        return (self.random_words or bool(self.early_stop)) and not self.punctured_row

    @property
    def wanted(self):
        """Failed frames that settle a point around the crossing."""
        return PAIR_FRAME_ERRORS if self.processors == 2 or self.punctured_row else WANTED_FRAME_ERRORS

    def rate(self, code):
        """Rate that sets the noise for an Eb/N0: of the sent bits with masks, of all bits without."""
        return code.rate if self.masks is None else sent_rate(code, self.masks)

    @property
    def cost(self):
        """Rough decode time of a batch, for the order of dispatch."""
        return 40 if self.kind == "spa" else self.window * self.iterations * (2 if self.random_words else 1)

    def decoder(self, code):
        """Function from float LLRs (frames, L, 2M) to hard decisions, with the issued and skipped row blocks."""
        if self.kind == "spa":
            flooding = FloodingDecoder(code, masks=self.masks)
            return lambda llr: (flooding.decode(llr.reshape(llr.shape[0], -1)).reshape(llr.shape), 0, 0)
        windowed = WindowedDecoder(code, self.window, self.iterations, SLOT, self.delay, self.beta, self.processors,
                                   self.early_stop, self.masks)

        def decode(llr):
            counts = {}
            hard = (windowed.decode(dmg_channel.quantize(llr, self.scale), counts=counts) < 0).astype(np.uint8)
            return hard, int(counts["issued"].sum()), int(counts["skipped"].sum())

        return decode


def study_code(j=J_MAX, table_file=None):
    """The shipped table at J = 4, the recommended (3,6) table or a candidate include of its form at J = 3."""
    if j == J_MAX:
        table, period = dmg_code.load_shipped(STUDY_M)
    else:
        table, period = dmg_code.load_recommended(STUDY_M, table_file or dmg_code.RECOMMENDED_FILE)
    return dmg_code.Code(table, period, STUDY_L, STUDY_M, j)


def measure(code, decode, ebn0_db, first_batch=0, batches=None, random_words=False, code_rate=None):
    """Batches of the same seeded noise for every decoder, until enough errors or frames.

    With batches given, exactly that many batches are run from first_batch on.
    decode returns hard decisions, or hard decisions with the issued and
    skipped row blocks. With random_words, every frame carries seeded random
    information through the reference encoder, and the noise is that of the
    all-zero codeword with the sign of every 1 bit turned. code_rate sets the
    noise for the Eb/N0, the rate of the code unless given.
    """
    code_rate = code.rate if code_rate is None else code_rate
    mask = code.info.reshape(code.length, COLS * code.m)
    point = Point()
    batch = first_batch

    def more():
        if batches is not None:
            return batch < first_batch + batches
        return point.frames < MIN_FRAMES or (point.errors < WANTED_ERRORS and point.frames < MAX_FRAMES)

    while more():
        rng = np.random.default_rng([SEED_BER, int(round(ebn0_db * 1000)), batch])
        batch += 1
        llr = dmg_channel.channel_llr(rng, (BATCH, code.length, COLS * code.m), ebn0_db, code_rate)
        sent = np.zeros(llr.shape, dtype=np.uint8)
        if random_words:
            words = np.random.default_rng([SEED_BER, int(round(ebn0_db * 1000)), batch - 1, SEED_WORDS])
            info = words.integers(0, 2, size=(BATCH, code.length - code.tails, code.m), dtype=np.uint8)
            sent = dmg_code.encode(code.table, code.period, code.length, code.m, info, code.j).reshape(llr.shape)
            llr = np.where(sent == 1, -llr, llr)
        decided = decode(llr)
        if isinstance(decided, tuple):
            decided, issued, skipped = decided
            point.issued += issued
            point.skipped += skipped
        wrong = (decided != sent)[:, mask]
        point.frames += BATCH
        point.bits += wrong.size
        point.errors += int(wrong.sum())
        point.frame_errors += int(wrong.any(axis=1).sum())
    return point


def crossing(curve):
    """Interval of Eb/N0 where log BER crosses the target, and the two points around it.

    The interval is one interpolated value, or the two points themselves when
    the upper one saw no error.
    """
    ordered = sorted(curve.items())
    for (x0, p0), (x1, p1) in zip(ordered, ordered[1:]):
        if p0.ber >= TARGET_BER > p1.ber:
            if p1.errors == 0:
                return (x0, x1), x0, x1
            y0, y1 = np.log10(p0.ber), np.log10(p1.ber)
            at = x0 + (np.log10(TARGET_BER) - y0) * (x1 - x0) / (y1 - y0)
            return (at, at), x0, x1
    return None, None, None


def interval_text(low, high):
    low_text, high_text = (f"{v:.2f}".replace("-", "−") for v in (low, high))
    return low_text if low_text == high_text else f"{low_text} to {high_text}"


def study_curve(job):
    """Coarse steps from the start until the target is bracketed, then two bisections."""
    config, start, step = job
    code = study_code(config.j, config.table_file)
    decode = config.decoder(code)
    curve = {}

    def run(x):
        curve[x] = measure(code, decode, x, random_words=config.random_words, code_rate=config.rate(code))
        curve[x].wanted = config.wanted
        p = curve[x]
        print(f"  {config.name:44s} {x:5.2f} dB  BER {p.ber:.2e}  {p.errors:6d} errors  {p.frames:4d} frames", flush=True)
        return p.ber

    x = start
    direction = 1 if run(x) >= TARGET_BER else -1
    while LOWEST_DB <= x <= HIGHEST_DB:
        x = round(x + direction * step, 3)
        above = run(x) >= TARGET_BER
        if above != (direction == 1):
            break

    # Bisect further while the upper point saw no error
    for count in range(BISECTIONS + EXTRA_BISECTIONS):
        _, x0, x1 = crossing(curve)
        if x0 is None or (count >= BISECTIONS and (curve[x1].errors or x1 - x0 < 0.01)):
            break
        run(round((x0 + x1) / 2, 4))
    return config, curve


# -----------------------------------------------------------------------------
# Frame-error rule at the points around a crossing
# -----------------------------------------------------------------------------
# Each point around a crossing is extended by chunks of CHUNK_BATCHES batches
# until it counts its wanted failed frames or MAX_EXTENDED_FRAMES
# frames. Chunks are run in parallel and speculatively, so a point keeps only
# the chunks up to the first one that settles it, and the result does not
# depend on the number of processes.
_decoders = {}


def chunk_worker(job):
    """Run one chunk (config, Eb/N0, first batch, batches) and return its point."""
    config, ebn0_db, first_batch, batches = job
    if config.name not in _decoders:
        code = study_code(config.j, config.table_file)
        _decoders[config.name] = (code, config.decoder(code))
    code, decode = _decoders[config.name]
    return measure(code, decode, ebn0_db, first_batch, batches, config.random_words, config.rate(code))


def chunks_wanted(point):
    """Chunks to schedule for an unsettled point, from its failed-frame rate so far."""
    missing = point.wanted - point.frame_errors
    rate = max(point.frame_errors, 1) / max(point.frames, 1)
    frames = min(missing / rate, MAX_EXTENDED_FRAMES - point.frames)
    return int(min(max(np.ceil(frames / (CHUNK_BATCHES * BATCH)), 1), MAX_CHUNKS_PER_ROUND))


def settle_crossings(results, run_chunks, per_round=MAX_CHUNKS_PER_ROUND):
    """Extend the points around every crossing until each is settled.

    results is a list of (config, curve); run_chunks maps a list of chunk jobs
    to their points, in order. The bracket is found again after every round,
    because an extended point can move it.
    """
    while True:
        jobs = []
        owners = []
        for index, (config, curve) in enumerate(results):
            _, x0, x1 = crossing(curve)
            for x in (x0, x1):
                if x is None or curve[x].settled:
                    continue
                first = curve[x].frames // BATCH
                for k in range(min(chunks_wanted(curve[x]), per_round)):
                    jobs.append((config, x, first + k * CHUNK_BATCHES, CHUNK_BATCHES))
                    owners.append((index, x))
        if not jobs:
            return
        for (index, x), point in zip(owners, run_chunks(jobs)):
            target = results[index][1][x]
            if not target.settled:
                target.add(point)


def study_configs(only_j=None, table_file=None, stopping_only=False):
    base = dict(window=WINDOW, iterations=ITERATIONS, delay=DELAY, beta=BETA, scale=dmg_channel.SCALE)
    if stopping_only:
        return stopping_configs(table_file)
    configs = [Config("spa"), Config("fixed", **base)]
    for delay in STUDY_DELAYS:
        configs.append(Config("fixed", **{**base, "delay": delay}))
    for beta in STUDY_BETAS:
        configs.append(Config("fixed", **{**base, "beta": beta}))
    for scale in STUDY_SCALES:
        configs.append(Config("fixed", **{**base, "scale": scale}))
    for window, iterations in STUDY_SHAPES:
        configs.append(Config("fixed", **{**base, "window": window, "iterations": iterations}))

    # The (3,6) code at the reset set, against its own reference
    configs.append(Config("spa", j=J_MIN, table_file=table_file))
    configs.append(Config("fixed", **base, j=J_MIN, table_file=table_file))

    # Pair issue: the reset set and W = 16 at J = 4, the reset set and the
    # sets that R = 2 newly fits at J = 3, each of these at three offsets
    for window, iterations in STUDY_PAIR_SHAPES:
        configs.append(Config("fixed", **{**base, "window": window, "iterations": iterations}, processors=2))
    configs.append(Config("fixed", **base, j=J_MIN, table_file=table_file, processors=2))
    for window, iterations in STUDY_PAIR_J3:
        for beta in STUDY_PAIR_BETAS:
            shape = {**base, "window": window, "iterations": iterations, "beta": beta}
            configs.append(Config("fixed", **shape, j=J_MIN, table_file=table_file, processors=2))

    configs.extend(stopping_configs(table_file)[3:])
    configs.extend(punctured_configs())
    return [c for c in configs if only_j is None or c.j == only_j]


def punctured_configs():
    """Every member of the nested family at Z = M on random codewords, then the aligned masks of member 4."""
    base = dict(delay=DELAY, beta=BETA, scale=dmg_channel.SCALE, random_words=True)
    configs = []
    for member in STUDY_MEMBERS:
        masks = family_masks(member)
        configs.append(Config("spa", masks=masks, member=member, random_words=True))
        for window, iterations in STUDY_PUNCT_SHAPES:
            configs.append(Config("fixed", window=window, iterations=iterations, processors=2, masks=masks, member=member,
                                  **base))
    configs.append(Config("spa", masks=STUDY_ALIGNED, member=4, random_words=True))
    configs.append(Config("fixed", window=WINDOW, iterations=ITERATIONS, processors=2, masks=STUDY_ALIGNED, member=4,
                          **base))
    return configs


def stopping_configs(table_file=None):
    """Both references, the reset set under pair issue on the all-zero codeword, then the early-stopping rows."""
    base = dict(window=WINDOW, iterations=ITERATIONS, delay=DELAY, beta=BETA, scale=dmg_channel.SCALE)
    configs = [Config("spa"), Config("spa", j=J_MIN, table_file=table_file), Config("fixed", **base, processors=2)]

    # Early stopping on random codewords, with the reset set also without it
    for j, window, iterations, early_stop in STUDY_STOPPING:
        shape = {**base, "window": window, "iterations": iterations}
        configs.append(Config("fixed", **shape, j=j, table_file=table_file if j == J_MIN else None, processors=2,
                              early_stop=early_stop, random_words=True))
    return configs


def use_seed(seed, max_frames=None):
    global SEED_BER, MAX_EXTENDED_FRAMES
    SEED_BER = seed
    if max_frames:
        MAX_EXTENDED_FRAMES = max_frames


def run_study(args):
    import multiprocessing

    use_seed(args.seed, args.max_frames)
    started = time.time()
    if args.only_punctured:
        configs = punctured_configs()
    else:
        configs = study_configs(args.only_j, args.j3_table, args.only_stopping)

    def start(config):
        if config.punctured_row:
            return args.start_punctured
        return args.start_spa if config.kind == "spa" else args.start

    jobs = [(c, start(c), args.step) for c in configs]

    # The slowest curves are dispatched first, so the pool does not end on one
    order = sorted(range(len(jobs)), key=lambda n: -configs[n].cost)
    with multiprocessing.Pool(args.jobs, initializer=use_seed, initargs=(args.seed, args.max_frames)) as pool:
        finished = pool.map(study_curve, [jobs[n] for n in order], chunksize=1)
        results = [None] * len(jobs)
        for n, result in zip(order, finished):
            results[n] = result

        def run_chunks(chunks):
            points = pool.map(chunk_worker, chunks, chunksize=1)
            for (config, x, first, _), p in zip(chunks, points):
                print(f"  {config.name:44s} {x:5.2f} dB  batches from {first:4d}  {p.errors:6d} errors  {p.frame_errors:3d} failed frames", flush=True)
            return points

        settle_crossings(results, run_chunks)

        # Skipped share above the crossing of every row with early stopping
        above = []
        for index, (config, curve) in enumerate(results):
            at = crossing(curve)[0]
            if config.early_stop and at is not None:
                above.append((index, round(at[1] + ABOVE_DB, 2)))
        points = run_chunks([(results[index][0], x, 0, ABOVE_BATCHES) for index, x in above])
        for (index, x), point in zip(above, points):
            results[index][0].above = (x, point)
    elapsed = time.time() - started
    options = {"only_stopping": args.only_stopping, "only_punctured": args.only_punctured, "start": args.start,
               "start_punctured": args.start_punctured, "max_frames": MAX_EXTENDED_FRAMES}
    if args.save:
        import pickle

        pathlib.Path(args.save).write_bytes(pickle.dumps((results, elapsed, args.jobs, options)))
        print(f"saved {args.save}")
    return write_results(results, elapsed, args.jobs, args.report, options)


def write_results(results, elapsed, jobs, report, options=None):

    entries = []
    references = {(config.j, config.masks): crossing(curve)[0] for config, curve in results if config.kind == "spa"}
    for config, curve in results:
        at, x0, x1 = crossing(curve)
        bracket = [curve[x] for x in (x0, x1) if x is not None]
        gap = None
        reference = references.get((config.j, config.masks))
        if config.kind != "spa" and at is not None and reference is not None:
            gap = (at[0] - reference[1], at[1] - reference[0])
        counts = [sum(getattr(p, name) for p in bracket) for name in ("frames", "errors")]
        around = [(x, curve[x]) for x in (x0, x1) if x is not None]
        entries.append((config, at, gap, *counts, around, curve))

    plain = [table_row(entry) for entry in entries if not entry[0].punctured_row]
    punctured = [punctured_row(entry) for entry in entries if entry[0].punctured_row]
    table = "\n".join(rst_table(rows, head) for rows, head in ((plain, HEAD), (punctured, PUNCT_HEAD)) if rows)
    print()
    print(table)
    print(f"elapsed {elapsed:.0f} s")
    if report:
        if options and options.get("only_stopping"):
            REPORT.write_text(splice_stopping(REPORT.read_text(), entries, elapsed, jobs, options))
        elif options and options.get("only_punctured"):
            REPORT.write_text(splice_punctured(REPORT.read_text(), entries, elapsed, jobs, options))
        else:
            REPORT.write_text(report_text(entries, elapsed, jobs))
        print(f"wrote {REPORT}")
    return 0


def table_row(entry):
    config, at, gap, frames, errors, around, _ = entry
    at_text = "not reached" if at is None else interval_text(*at)
    counts = (str(frames), str(errors), " + ".join(str(p.frame_errors) for _, p in around) or "-")
    if config.kind == "spa":
        return (str(config.j), "sum-product", "-", "-", "-", "-", "-", "-", at_text, "-", *counts)
    gap_text = "-" if gap is None else interval_text(*gap)
    settings = (config.window, config.iterations, config.processors, config.delay, config.beta)
    decoder = "windowed min-sum" + (" ES" if config.early_stop else "") + (" random" if config.random_words else "")
    return (str(config.j), decoder, *map(str, settings), f"{config.scale:g}", at_text, gap_text, *counts)


def pair_row(entry, reference):
    config, at, gap, frames, errors, around, _ = entry
    at_text = "not reached" if at is None else interval_text(*at)
    reference_text = "not reached" if reference is None else interval_text(*reference)
    gap_text = "-" if gap is None else interval_text(*gap)
    target = "not measured" if gap is None else {"meets": "met", "misses": "missed", "may miss": "open"}[outcome_text(*gap)]
    counts = (str(frames), str(errors), " + ".join(str(p.frame_errors) for _, p in around) or "-")
    shape = f"W = {config.window}, I = {config.iterations}"
    return (shape, str(config.j), str(config.beta), at_text, reference_text, gap_text, target, *counts)


def rst_table(rows, head=None):
    head = head or HEAD
    widths = [max(len(r[i]) for r in rows + [head]) for i in range(len(head))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(head, widths)).rstrip(), rule]
    lines.extend("  ".join(v.ljust(w) for v, w in zip(r, widths)).rstrip() for r in rows)
    lines.append(rule)
    return "\n".join(lines)


def outcome_text(low, high):
    if high <= TARGET_GAP_DB:
        return "meets"
    if low > TARGET_GAP_DB:
        return "misses"
    return "may miss"


def pair_verdicts(pairs, single):
    """Sentences on the R = 2 rows: the (4,8) sets, then the (3,6) gap of known issue K23."""
    text = []
    reset_single = {e[0].j: e for e in single if e[0].kind != "spa" and (e[0].window, e[0].iterations, e[0].delay,
                                                                           e[0].beta, e[0].scale)
                    == (WINDOW, ITERATIONS, DELAY, BETA, dmg_channel.SCALE)}

    def shape(config):
        return f"W = {config.window} and I = {config.iterations}"

    for config, at, gap, *_ in [e for e in pairs if e[0].j == J_MAX]:
        if gap is None:
            text.append(f"At J = 4 with {shape(config)} one of the two decoders did not reach a BER of 1e-4 in the range run.")
            continue
        sentence = (f"At J = 4 with {shape(config)} under pair issue the windowed decoder reaches a BER of 1e-4 at "
                    f"{interval_text(*at)} dB, a gap of {interval_text(*gap)} dB to the sum-product decoder, so it "
                    f"{outcome_text(*gap)} the required {TARGET_GAP_DB} dB.")
        alone = reset_single.get(J_MAX)
        if (config.window, config.iterations) == (WINDOW, ITERATIONS) and alone and alone[1] is not None:
            sentence += f" One row processor reaches it at {interval_text(*alone[1])} dB with the same set."
        text.append(sentence)

    wide_text, text = text, []
    narrow = [e for e in pairs if e[0].j == J_MIN]
    for config, at, gap, *_ in narrow:
        if (config.window, config.iterations, config.beta) != (WINDOW, ITERATIONS, BETA):
            continue
        if gap is None:
            text.append("At J = 3 the reset set under pair issue did not reach a BER of 1e-4 in the range run.")
            continue
        sentence = (f"At J = 3 the reset set under pair issue reaches 1e-4 at {interval_text(*at)} dB, a gap of "
                    f"{interval_text(*gap)} dB, so it {outcome_text(*gap)} the required {TARGET_GAP_DB} dB.")
        alone = reset_single.get(J_MIN)
        if alone and alone[1] is not None:
            sentence += f" One row processor reaches it at {interval_text(*alone[1])} dB."
        text.append(sentence)

    fresh = [e for e in narrow if (e[0].window, e[0].iterations) in STUDY_PAIR_J3 and e[2] is not None]
    closing = [e for e in fresh if e[0].beta == BETA and e[2][1] <= TARGET_GAP_DB]
    other_beta = [e for e in fresh if e[0].beta != BETA and e[2][1] <= TARGET_GAP_DB]
    open_rows = [e for e in fresh if outcome_text(*e[2]) == "may miss"]
    if closing:
        names = " and ".join(f"{shape(e[0])} ({interval_text(*e[2])} dB)" for e in closing)
        text.append(f"Of the sets run that R = 2 newly fits at P = 16, {names} at β = {BETA} "
                    f"{'closes' if len(closing) == 1 else 'close'} the (3,6) gap to {TARGET_GAP_DB} dB or less.")
    elif other_beta:
        names = " and ".join(f"{shape(e[0])} with β = {e[0].beta} ({interval_text(*e[2])} dB)" for e in other_beta)
        text.append(f"No set run that R = 2 newly fits at P = 16 closes the (3,6) gap at β = {BETA}. Only another offset "
                    f"closes it: {names}.")
    elif fresh:
        best = min(fresh, key=lambda e: e[2][1])
        text.append(f"No set run that R = 2 newly fits at P = 16 closes the (3,6) gap at any of the offsets run. The best "
                    f"figure is {interval_text(*best[2])} dB, with {shape(best[0])} and β = {best[0].beta}.")
    else:
        text.append("No set run that R = 2 newly fits at P = 16 reached a BER of 1e-4 at J = 3 in the range run.")
    for config, _, gap, *_ in fresh:
        if config.beta == BETA and gap[1] > TARGET_GAP_DB:
            text.append(f"With {shape(config)} at β = {BETA} the gap is {interval_text(*gap)} dB, so that set "
                        f"{outcome_text(*gap)} the required {TARGET_GAP_DB} dB.")
    for window, iterations in STUDY_PAIR_J3:
        offsets = [e for e in fresh if (e[0].window, e[0].iterations) == (window, iterations)]
        if len(offsets) > 1:
            best = min(offsets, key=lambda e: e[1][1])[0]
            text.append(f"Of the {len(offsets)} offsets run with W = {window} and I = {iterations}, β = {best.beta} "
                        "gives the lowest crossing.")
    if any(e[2] is not None and e[2][1] < 0 for e in pairs):
        wide_text.append(f"A negative gap means that the windowed decoder reaches 1e-4 at a lower Eb/N0 than the "
                         f"reference, whose flooding schedule stops after {SPA_ITERATIONS} iterations on the whole frame.")
    if open_rows:
        names = ", ".join(f"{shape(e[0])} with β = {e[0].beta}" for e in open_rows)
        text.append(f"The gap interval of {names} contains {TARGET_GAP_DB} dB, so the target is open for "
                    f"{'that row' if len(open_rows) == 1 else 'those rows'}.")
    return " ".join(wide_text), " ".join(text)


def skipped_at(at, around):
    """Skipped fraction at the crossing, linear in Eb/N0 between the two points around it, as (low, high)."""
    if at is None or len(around) != 2:
        return None
    (x0, p0), (x1, p1) = around
    f0, f1 = p0.skipped_fraction, p1.skipped_fraction
    if at[0] != at[1]:
        return (min(f0, f1), max(f0, f1))
    value = f0 + (at[0] - x0) * (f1 - f0) / (x1 - x0)
    return (value, value)


def fine_text(at):
    """A crossing to a thousandth of a dB, for comparing two crossings."""
    low, high = (f"{v:.3f}" for v in at)
    return low if low == high else f"{low} to {high}"


def percent_text(low, high):
    if high == 0:
        return "0"
    low_text, high_text = (f"{100 * v:.2f}" for v in (low, high))
    return low_text if low_text == high_text else f"{low_text} to {high_text}"


def stopping_row(entry, reference):
    config, at, _, _, _, around, _ = entry
    row = pair_row(entry, reference)
    skipped = skipped_at(at, around)
    skipped_text = "-" if skipped is None else percent_text(*skipped)
    above = getattr(config, "above", None)
    above_text = "-" if above is None else percent_text(above[1].skipped_fraction, above[1].skipped_fraction)
    return (row[0], row[1], str(config.early_stop), *row[3:7], skipped_text, above_text, *row[7:])


def stopping_verdicts(stopping, pairs):
    """Sentences on the early-stopping rows: codeword, timing rule of the reset set, then each ES = 1 row."""
    text = []

    def find(rows, j, window, iterations, early_stop=0):
        for entry in rows:
            config = entry[0]
            if (config.j, config.window, config.iterations, config.beta, config.early_stop) == (j, window, iterations, BETA, early_stop):
                return entry
        return None

    random_reset = find(stopping, J_MAX, WINDOW, ITERATIONS)
    zero_reset = find(pairs, J_MAX, WINDOW, ITERATIONS)
    if random_reset and zero_reset and random_reset[1] is not None and zero_reset[1] is not None:
        at_random, at_zero = random_reset[1], zero_reset[1]
        difference = max(abs(at_random[1] - at_zero[0]), abs(at_random[0] - at_zero[1]))
        spacing = max(entry[5][1][0] - entry[5][0][0] for entry in (random_reset, zero_reset))
        sentence = (f"With ES = 0 the reset set at J = 4 reaches 1e-4 at {fine_text(at_random)} dB on random "
                    f"codewords and at {fine_text(at_zero)} dB on the all-zero codeword, a difference of "
                    f"{difference:.3f} dB.")
        if difference <= spacing:
            sentence += (f" The two crossings agree within the {spacing:.4g} dB between the two points around a "
                         "crossing, so the codeword does not change the crossing at the resolution of the study.")
        else:
            sentence += (f" The difference is larger than the {spacing:.4g} dB between the two points around a "
                         "crossing, so the codeword changes the crossing at the resolution of the study.")
        text.append(sentence)
    else:
        text.append("The crossing of the reset set at J = 4 with ES = 0 is not known for both codewords, so the "
                    "two codewords are not compared.")

    stopped_reset = find(stopping, J_MAX, WINDOW, ITERATIONS, 1)
    if stopped_reset and random_reset and stopped_reset[1] is not None and random_reset[1] is not None:
        text.append(f"With ES = 1 the reset set at J = 4 reaches 1e-4 at {fine_text(stopped_reset[1])} dB, against "
                    f"{fine_text(random_reset[1])} dB with ES = 0 on the same random codewords and noise.")

    for entry in stopping:
        config, at, gap, _, _, around, _ = entry
        if not config.early_stop:
            continue
        shape = f"W = {config.window}, I = {config.iterations} and ES = 1"
        if gap is None:
            text.append(f"At J = {config.j} with {shape} one of the two decoders did not reach a BER of 1e-4 in the range run.")
            continue
        skipped = skipped_at(at, around)
        sentence = (f"At J = {config.j} with {shape} the decoder reaches 1e-4 at {interval_text(*at)} dB, a gap of "
                    f"{interval_text(*gap)} dB, so it {outcome_text(*gap)} the required {TARGET_GAP_DB} dB, and "
                    f"{percent_text(*skipped)} % of the issues due are skipped at the crossing.")
        above = getattr(config, "above", None)
        if above is not None:
            x, point = above
            sentence += (f" At {x:.2f} dB, {ABOVE_DB:g} dB above it, {percent_text(point.skipped_fraction, point.skipped_fraction)} % "
                         f"are skipped over {point.frames} frames with {point.errors} bit errors.")
        plain = find(pairs, config.j, config.window, config.iterations)
        if plain and plain[1] is not None:
            sentence += (f" Section 2.2 gives {interval_text(*plain[1])} dB for the same set without early stopping "
                         "on the all-zero codeword.")
        text.append(sentence)
    text.append("On a noise-free frame at the reset set 13 issues of 16 are skipped (Codec Specification, section "
                "12.4), so 81.25 % is the most that this set can skip away from the frame edges. With noise the first "
                "visit of the newest row block reads the committed channel signs, so it disturbs in nearly every "
                "slot and clears its three older neighbours, and a visit that turns any one of the Z hard decisions "
                "of its columns disturbs as well.")
    return " ".join(text[:2]), " ".join(text[2:])


def listed_sets(sets):
    """W = 8 and 10 with I = 3, and W = 16 with I = 2: sets grouped by I, I falling."""
    groups = []
    for iterations in sorted({i for _, i in sets}, reverse=True):
        windows = sorted(w for w, i in sets if i == iterations)
        runs = []
        for w in windows:
            if runs and w == runs[-1][1] + 1:
                runs[-1][1] = w
            else:
                runs.append([w, w])
        names = []
        for a, b in runs:
            names.extend([str(a)] if a == b else ([str(a), str(b)] if b == a + 1 else [f"{a} to {b}"]))
        text = names[0] if len(names) == 1 else ", ".join(names[:-1]) + " and " + names[-1]
        groups.append(f"W = {text} with I = {iterations}")
    return groups[0] if len(groups) == 1 else ", ".join(groups[:-1]) + ", and " + groups[-1]


def method_paragraphs():
    """Paragraphs of section 1, which do not depend on the results."""
    return [
        (
            f"The study decodes two codes at M = {STUDY_M} and L = {STUDY_L} over BPSK and AWGN with the "
            "all-zero codeword, except in sections 2.3 and 3. The (4,8) code is the shipped T = 3 table at J = 4 "
            f"(rate {dmg_channel.rate(STUDY_L, J_MAX):.4f}), and the (3,6) code is the recommended T = 3 table at "
            f"J = 3 (rate {dmg_channel.rate(STUDY_L, J_MIN):.4f}). Every decoder of a code sees the same seeded "
            "noise at a given Eb/N0. The reference of each code is a floating-point "
            f"flooding sum-product decoder on the whole frame of that code, with at most {SPA_ITERATIONS} "
            "iterations and an early stop on a zero syndrome. It takes unquantized LLRs, and the tail "
            "information bits are known to it. The other rows are the bit-exact model of the windowed layered "
            f"offset min-sum decoder with P = {SLOT}, fed with 6-bit LLRs. The quantizer scale is given in LSBs "
            "per unit of channel LLR. With one row processor (R = 1) the model issues one window index a cycle. "
            "With two (R = 2) it issues the window indices in pairs, both row blocks of a pair read the stores "
            "as they stand at the issue cycle, and their write-backs land together D cycles later, processor 0 "
            "first, as in the Codec Specification (sections 5.1, 6.3 and 6.4)."
        ),
        (
            "The bit error rate counts the information bits of positions 0 to L−J only, because the tail "
            f"information bits are known. Each Eb/N0 point runs batches of {BATCH} frames until {WANTED_ERRORS} "
            f"bit errors or {MAX_FRAMES} frames. A curve is stepped by 0.25 dB until it crosses 1e-4 and is then "
            "bisected twice, and again while the point above the crossing has no error. The crossing is "
            "interpolated linearly in log BER between the two closest points around it, and the frame and "
            "bit-error counts in the table are the sums over these two points. Errors of a failed frame come "
            "in bursts, so each of the two points is then extended by chunks of "
            f"{CHUNK_BATCHES} batches until it counts at least {WANTED_FRAME_ERRORS} failed frames ({PAIR_FRAME_ERRORS} "
            f"for R = 2) or has run "
            f"{MAX_EXTENDED_FRAMES} frames, and the points around the crossing are found again after every "
            "round, because an extended point can move them. The frame-error column gives the failed frames of "
            "the lower and the upper point."
        ),
    ]


def stopping_section(stopping, pairs, references, note=None):
    """Lines of section 2.3, with note as its last paragraph when given."""
    stopping_intro = (
        "The table below gives the figures of early stopping (Codec Specification, section 12) with two row "
        f"processors at D = {DELAY}, β = {BETA} and scale {dmg_channel.SCALE:g}. These rows send random "
        "information, drawn from a seed of its own for every batch and encoded by the reference encoder, "
        "because a posterior of 0 is decided 0 and would read as a correct bit of the all-zero codeword. The "
        "noise is that of the other rows with the sign turned on every 1 bit. The reference is the sum-product "
        f"row of the same J in section 2.1, and the target is a gap of at most {TARGET_GAP_DB} dB. The reset set "
        "is run at J = 4 with ES = 0 and ES = 1, and W = 16 with I = 2 is run with ES = 1 at J = 4 and at J = 3 "
        "on the recommended table. Early stopping follows the settled bits of the row blocks of the window. "
        "The first skipped column gives the issues of row blocks that were skipped as a "
        "share of all issues due, interpolated linearly in Eb/N0 between the two points around the crossing. "
        f"The second gives that share at {ABOVE_DB:g} dB above the crossing, rounded to 0.01 dB, over "
        f"{ABOVE_BATCHES * BATCH} frames of the same seeded noise."
    )
    table = rst_table([stopping_row(e, references.get(e[0].j)) for e in stopping], STOPPING_HEAD)
    paragraphs = [p for p in (*stopping_verdicts(stopping, pairs), note) if p]
    lines = ["2.3 Early stopping", "------------------", "", fill_text(stopping_intro), "", table, ""]
    for paragraph in paragraphs:
        lines.extend([fill_text(paragraph), ""])
    return lines


def reached_text(at):
    return "not reached" if at is None else f"{interval_text(*at)} dB"


def fill_text(text):
    import textwrap

    return textwrap.fill(text, width=76, break_on_hyphens=False)


def splice_stopping(page, entries, elapsed, jobs, options):
    """The page with section 2.3 and the method written from a run of the early-stopping rows alone.

    Every other section is kept as it stands.
    """
    references = {e[0].j: e[1] for e in entries if e[0].kind == "spa"}
    pairs = [e for e in entries if e[0].kind != "spa" and e[0].processors == 2 and not e[0].stopping_row]
    stopping = [e for e in entries if e[0].kind != "spa" and e[0].stopping_row]
    limit = options.get("max_frames", MAX_EXTENDED_FRAMES)
    short = [(e[0], x, p) for e in stopping for x, p in e[5] if p.frame_errors < p.wanted]
    note = " ".join(
        f"The point at {x:.2f} dB of the J = {config.j} W = {config.window}, I = {config.iterations}, ES = "
        f"{config.early_stop} row counts {point.frame_errors} failed frames in {point.frames} frames, below the "
        f"{point.wanted} of the rule, because the run stops at {limit} frames a point."
        for config, x, point in short)
    if not short:
        note = (f"Every crossing of this section rests on at least {PAIR_FRAME_ERRORS} failed frames at each of the "
                "two points around it.")
    loaded = options.get("loaded", False)
    arguments = f"--only-stopping --start {options['start']:g} "
    arguments += f"--max-frames {limit} " if limit != MAX_EXTENDED_FRAMES else ""
    arguments += "--save FILE" if loaded else "--report"
    note += (
        f" The rows of this section, the sum-product rows and the pair-issue reset set at J = 4 were measured by "
        f"``make ber BER_JOBS={jobs} BER_ARGS=\"{arguments}\"``, which ran for {elapsed:.0f} s on {jobs} "
        f"process{'es' if jobs != 1 else ''}"
        + (", and the section was written from that file by ``make ber BER_ARGS=\"--load FILE --report\"``."
           if loaded else ".")
        + " That run gave the sum-product crossings "
        f"{reached_text(references[J_MAX])} at J = 4 and {reached_text(references[J_MIN])} at J = 3, "
        "which are the references of this section, and "
        f"{reached_text(pairs[0][1] if pairs else None)} for the pair-issue reset set on the all-zero "
        "codeword. The other rows of the page were not run again."
    )
    section = "\n".join(stopping_section(stopping, pairs, references, note))

    method = fill_text(method_paragraphs()[0])
    page, count = re.subn(r"(1 Method\n=+\n\n).*?(\n\n)", lambda m: m.group(1) + method + m.group(2), page, count=1,
                          flags=re.S)
    if count != 1:
        raise ValueError(f"{REPORT}: no method section")
    page = re.sub(r"2\.3 Early stopping\n-+\n.*?(?=2\.\d Counts\n)", "", page, flags=re.S)
    page, count = re.subn(r"2\.\d Counts\n-+\n", lambda m: section + "\n2.4 Counts\n----------\n", page, count=1)
    if count != 1:
        raise ValueError(f"{REPORT}: no counts section")
    return page


# -----------------------------------------------------------------------------
# Punctured codes
# -----------------------------------------------------------------------------
def decoder_text(config):
    if config.kind == "spa":
        return "sum-product"
    return f"W = {config.window}, I = {config.iterations}"


def punctured_row(entry):
    """Row of the console table of a punctured run."""
    config, at, gap, frames, errors, around, _ = entry
    reference = None if gap is None else (at[0] - gap[1], at[1] - gap[0])
    return (str(config.member), masks_text(config.masks), decoder_text(config),
            f"{sent_rate(study_code(), config.masks):.3f}", "not reached" if at is None else interval_text(*at),
            "-" if reference is None else interval_text(*reference), "-" if gap is None else interval_text(*gap),
            str(frames), str(errors), " + ".join(str(p.frame_errors) for _, p in around) or "-")


def target_text(gap):
    return "not measured" if gap is None else {"meets": "met", "misses": "missed", "may miss": "open"}[outcome_text(*gap)]


def punctured_section(entries, elapsed, jobs, options):
    """Lines of section 3 from the punctured rows; options of a run of those rows alone, or None."""
    code = study_code()
    family = [e for e in entries if e[0].masks == family_masks(e[0].member)]
    aligned = [e for e in entries if e[0].masks == STUDY_ALIGNED]

    def find(rows, member, kind, shape=None):
        for entry in rows:
            config = entry[0]
            if config.member == member and config.kind == kind and (shape is None or
                                                                    (config.window, config.iterations) == shape):
                return entry
        return None

    def at_text(entry):
        return "not run" if entry is None else reached_text(entry[1]).replace(" dB", "")

    def gap_text(entry):
        return "-" if entry is None or entry[2] is None else interval_text(*entry[2])

    lanes = STUDY_M // 8
    method = (
        f"This section gives the error rate of every member of the nested family (Codec Specification, section "
        f"13.5) on the (4,8) code of section 1 at J = 4, Z = M = {STUDY_M} and L = {STUDY_L}. Position t uses "
        f"mask PM[t mod 4], and the {lanes} bits of every punctured parity beat enter the windowed decoder as an "
        "LLR of 0 and the sum-product decoder as an LLR of 0.0. With every mask 0 both decoders are those of "
        "section 2. Every frame carries random information encoded by the reference encoder, as in section 2.3, "
        "and the bit error rate counts the information bits of positions 0 to L−J, none of which is punctured. "
        f"The windowed rows use two row processors with D = {DELAY}, β = {BETA} and scale "
        f"{dmg_channel.SCALE:g}, at the reset set (W = {WINDOW}, I = {ITERATIONS}) and at W = 16, I = 2. The "
        "reference of every row is the sum-product decoder on the same punctured code, and the target is a gap "
        f"of at most {TARGET_GAP_DB} dB."
    )
    schedule = (
        f"The windowed rows run at P = {SLOT} for every member. The schedule of the decoder depends on P only "
        "through the fit rules, and the self-test of the script decodes member 4 at the reset set at P = 12, its "
        f"smallest P, and at P = {SLOT} and finds the same posteriors. W = 16 with I = 2 and R = 2 needs P = 16 "
        "by the fit rules for every member."
    )
    rate_intro = (
        "Eb/N0 is given per information bit at the rate of the sent bits. With K = (L−J+1)·Z information bits "
        "and p(q) parity beats punctured by PM[q], the rate and the noise of unit-energy BPSK are::"
    )
    formula = [
        "    R_s = K / (K + L·Z − LANES · Σ p(t mod 4), t = 0 to L−1)",
        "    σ²  = 1 / (2 · R_s · Eb/N0)",
    ]
    rate_note = (
        f"LANES is M/8 = {lanes}. A tail position sends its parity bits alone, so member 0 has R_s = "
        f"{sent_rate(code, family_masks(0)):.4f}, against the rate {code.rate:.4f} of section 1, which counts the "
        "tail information bits as sent. At the same noise a crossing of member 0 therefore reads "
        f"{10 * np.log10(sent_rate(code, family_masks(0)) / code.rate):.3f} dB lower here than in section 2."
    )

    rows = []
    for member in STUDY_MEMBERS:
        spa = find(family, member, "spa")
        row = [str(member), masks_text(family_masks(member)), f"{sent_rate(code, family_masks(member)):.3f}",
               at_text(spa)]
        for shape in STUDY_PUNCT_SHAPES:
            windowed = find(family, member, "fixed", shape)
            row += [at_text(windowed), gap_text(windowed), target_text(None if windowed is None else windowed[2])]
        rows.append(tuple(row))
    head = ("Member", "PM[0] to PM[3]", "Rate sent", "Sum-product (dB)", "W = 8, I = 2 (dB)", "Gap (dB)", "Target",
            "W = 16, I = 2 (dB)", "Gap (dB)", "Target")
    results_intro = (
        "The table below gives the Eb/N0 at which each decoder reaches a BER of 1e-4 on every member, and the gap "
        f"of each windowed set to the sum-product decoder on the same member. The target column reads met when the "
        f"gap is at most {TARGET_GAP_DB} dB and open when the gap interval contains it."
    )
    verdicts = []
    for shape in STUDY_PUNCT_SHAPES:
        measured = [(m, find(family, m, "fixed", shape)) for m in STUDY_MEMBERS]
        measured = [(m, e) for m, e in measured if e is not None]
        missing = [m for m, e in measured if e[2] is None]
        verdict = {m: outcome_text(*e[2]) for m, e in measured if e[2] is not None}
        name = f"W = {shape[0]} and I = {shape[1]}"
        met = [m for m, v in verdict.items() if v == "meets"]
        other = [m for m, v in verdict.items() if v != "meets"]
        sentence = f"With {name} "
        if met and not other and not missing:
            sentence += f"every member meets the required {TARGET_GAP_DB} dB."
        else:
            parts = []
            if met:
                parts.append(f"member{'s' if len(met) > 1 else ''} {joined(met)} {'meet' if len(met) > 1 else 'meets'} "
                             f"the required {TARGET_GAP_DB} dB")
            for m in other:
                parts.append(f"member {m} {verdict[m]} it with a gap of {interval_text(*find(family, m, 'fixed', shape)[2])} dB")
            if missing:
                parts.append(f"the gap of member{'s' if len(missing) > 1 else ''} {joined(missing)} is not known, because "
                             "a decoder did not reach a BER of 1e-4 in the range run")
            sentence += joined(parts) + "."
        verdicts.append(sentence)
    if any(e[2] is not None and e[2][1] < 0 for e in entries):
        verdicts.append("A negative gap means that the windowed decoder reaches 1e-4 at a lower Eb/N0 than the "
                        f"reference, whose flooding schedule stops after {SPA_ITERATIONS} iterations on the whole frame.")
    cost = []
    for kind, shape, label in (("spa", None, "sum-product decoder"), ("fixed", (WINDOW, ITERATIONS), "reset set"),
                               ("fixed", STUDY_PUNCT_SHAPES[-1], "W = 16 set")):
        ends = [find(family, m, kind, shape) for m in (0, STUDY_MEMBERS[-1])]
        if all(e is not None and e[1] is not None for e in ends):
            rise = (ends[1][1][0] - ends[0][1][1], ends[1][1][1] - ends[0][1][0])
            cost.append(f"{interval_text(*rise)} dB for the {label}")
    if cost:
        verdicts.append(f"From member 0 to member {STUDY_MEMBERS[-1]} the crossing rises by {joined(cost)}, while "
                        f"the rate of the sent bits rises from "
                        f"{sent_rate(code, family_masks(0)):.3f} to {sent_rate(code, family_masks(STUDY_MEMBERS[-1])):.3f}.")

    # Aligned masks against the family at member 4
    alt_rows = []
    for name, rows_of in (("staggered", family), ("aligned", aligned)):
        spa = find(rows_of, 4, "spa")
        windowed = find(rows_of, 4, "fixed", (WINDOW, ITERATIONS))
        masks = family_masks(4) if name == "staggered" else STUDY_ALIGNED
        alt_rows.append((name, masks_text(masks), f"{sent_rate(code, masks):.3f}", at_text(spa), at_text(windowed),
                         gap_text(windowed), target_text(None if windowed is None else windowed[2])))
    alt_head = ("Masks", "PM[0] to PM[3]", "Rate sent", "Sum-product (dB)", "W = 8, I = 2 (dB)", "Gap (dB)", "Target")
    alt_intro = (
        f"In the family, phases 0 and 2 puncture odd parity beats and phases 1 and 3 even ones. The table below "
        f"sets member 4 against masks that puncture the same beats in every phase, PM = {masks_text(STUDY_ALIGNED)}, "
        "with the same count of punctured beats, at the reset set on the same noise and information."
    )
    staggered = find(family, 4, "fixed", (WINDOW, ITERATIONS))
    other = find(aligned, 4, "fixed", (WINDOW, ITERATIONS))
    if staggered is None or other is None or staggered[1] is None or other[1] is None:
        alt_verdict = ("The crossing of the reset set is not known for both masks, so the staggered family and the "
                       "aligned masks are not compared.")
    else:
        spacing = max(e[5][1][0] - e[5][0][0] for e in (staggered, other))
        difference = (other[1][0] - staggered[1][1], other[1][1] - staggered[1][0])
        if difference[0] > spacing:
            word = "the staggered family is better"
        elif difference[1] < -spacing:
            word = "the staggered family is worse"
        else:
            word = "the two are equal at the resolution of the study"
        later = difference[0] >= 0
        shown = difference if later else (-difference[1], -difference[0])
        alt_verdict = (
            f"At the reset set the specified staggered masks reach 1e-4 at {fine_text(staggered[1])} dB and the "
            f"aligned masks at {fine_text(other[1])} dB, so the aligned masks cross "
            f"{interval_text(*shown)} dB {'later' if later else 'earlier'}. The two points around a crossing are up "
            f"to {spacing:.4g} dB apart, so {word}."
        )
        references = [find(rows_of, 4, "spa") for rows_of in (family, aligned)]
        if all(e is not None and e[1] is not None for e in references):
            alt_verdict += (f" The sum-product decoder crosses at {fine_text(references[0][1])} dB with the staggered "
                            f"masks and at {fine_text(references[1][1])} dB with the aligned masks.")

    # Counts and what was run
    count_rows = []
    for config, at, gap, frames, errors, around, _ in entries:
        masks = "staggered" if config.masks == family_masks(config.member) else "aligned"
        count_rows.append((str(config.member), masks, decoder_text(config), str(frames), str(errors),
                           " + ".join(str(p.frame_errors) for _, p in around) or "-"))
    count_head = ("Member", "Masks", "Decoder", "Frames", "Bit errors", "Frame errors")
    limit = MAX_EXTENDED_FRAMES if options is None else options.get("max_frames", MAX_EXTENDED_FRAMES)
    counts_intro = (
        "The table below gives the frames, bit errors and failed frames of the two points around each crossing, "
        f"summed as in section 1. Each of the two points is extended until it counts {PAIR_FRAME_ERRORS} failed "
        f"frames or has run {limit} frames. The frame-error column gives the failed frames of the lower and the "
        "upper point."
    )
    short = [(e[0], x, p) for e in entries for x, p in e[5] if p.frame_errors < p.wanted]
    notes = []
    shortfalls = []
    for config, x, point in short:
        masks = "" if config.masks == family_masks(config.member) else " aligned"
        decoder = "the sum-product decoder" if config.kind == "spa" else decoder_text(config)
        shortfalls.append(f"{x:.2f} dB of member {config.member}{masks} with {decoder} ({point.frame_errors} in "
                          f"{point.frames} frames)")
    if short:
        notes.append(f"These points count fewer failed frames than the {PAIR_FRAME_ERRORS} of the rule, because the run "
                     f"stops at {limit} frames a point: {joined(shortfalls)}. Every other point around a crossing of "
                     f"this section counts at least {PAIR_FRAME_ERRORS}.")
    if not short:
        notes.append(f"Every crossing of this section rests on at least {PAIR_FRAME_ERRORS} failed frames at each of "
                     "the two points around it.")
    notes.append(
        "Not run with puncturing: one row processor, J = 3, Z below M, early stopping, and the other offsets, "
        "scales and sets of section 2. The aligned masks are run at member 4 and the reset set only."
    )
    if options is None:
        run = (f"The section is written by ``make ber BER_ARGS=--report`` with the rest of the page, which ran for "
               f"{elapsed:.0f} s on {jobs} process{'es' if jobs != 1 else ''}.")
    else:
        arguments = f"--only-punctured --start-punctured {options['start_punctured']:g} "
        arguments += f"--max-frames {limit} " if limit != MAX_EXTENDED_FRAMES else ""
        arguments += "--save FILE" if options.get("loaded") else "--report"
        run = (f"The rows of this section were measured by ``make ber BER_JOBS={jobs} BER_ARGS=\"{arguments}\"``, "
               f"which ran for {elapsed:.0f} s on {jobs} process{'es' if jobs != 1 else ''}")
        run += (", and the section was written from that file by ``make ber BER_ARGS=\"--load FILE --report\"``."
                if options.get("loaded") else ".")
        run += " The other sections of the page were not run again."
    notes.append(run)

    lines = ["3 Punctured codes", "=================", "", "3.1 Method", "----------", "", fill_text(method), "",
             fill_text(schedule), "", fill_text(rate_intro), "", *formula, "", fill_text(rate_note), "",
             "3.2 Nested family", "-----------------", "", fill_text(results_intro), "", rst_table(rows, head), "",
             *[part for sentence in verdicts for part in (fill_text(sentence), "")],
             "3.3 Aligned masks", "-----------------", "", fill_text(alt_intro), "", rst_table(alt_rows, alt_head),
             "", fill_text(alt_verdict), "",
             "3.4 Counts", "----------", "", fill_text(counts_intro), "", rst_table(count_rows, count_head), "",
             *[part for note in notes for part in (fill_text(note), "")]]
    return lines


def joined(items):
    items = [str(item) for item in items]
    return items[0] if len(items) == 1 else ", ".join(items[:-1]) + " and " + items[-1]


def splice_punctured(page, entries, elapsed, jobs, options):
    """The page with section 3 written from a run of the punctured rows alone, every other section kept."""
    section = "\n".join(punctured_section(entries, elapsed, jobs, options))
    method = fill_text(method_paragraphs()[0])
    page, count = re.subn(r"(1 Method\n=+\n\n).*?(\n\n)", lambda m: m.group(1) + method + m.group(2), page, count=1,
                          flags=re.S)
    if count != 1:
        raise ValueError(f"{REPORT}: no method section")
    page = re.sub(r"\n3 Punctured codes\n=+\n.*\Z", "\n", page, flags=re.S)
    return page.rstrip("\n") + "\n\n" + section.rstrip("\n") + "\n"


def report_text(entries, elapsed, jobs):
    import textwrap

    not_run = [s for s in pair_only_sets() if s not in STUDY_PAIR_J3]
    punctured = [e for e in entries if e[0].punctured_row]
    entries = [e for e in entries if not e[0].punctured_row]

    single = [e for e in entries if e[0].kind == "spa" or e[0].processors == 1]
    pairs = [e for e in entries if e[0].kind != "spa" and e[0].processors == 2 and not e[0].stopping_row]
    stopping = [e for e in entries if e[0].kind != "spa" and e[0].stopping_row]
    table = rst_table([table_row(entry)[:4] + table_row(entry)[5:] for entry in single], HEAD[:4] + HEAD[5:])
    references = {e[0].j: e[1] for e in entries if e[0].kind == "spa"}
    pair_table = rst_table([pair_row(e, references.get(e[0].j)) for e in pairs], PAIR_HEAD)

    # (4,8) rows first, reference then reset set, then the (3,6) rows
    wide = [e for e in single if e[0].j == J_MAX]
    narrow = [e for e in single if e[0].j == J_MIN]

    base = wide[1]
    if base[2] is None:
        verdict = "One of the two decoders did not reach a BER of 1e-4 in the range run, so the gap of the reset set at J = 4 is not known."
    else:
        low, high = base[2]
        verdict = (
            f"At J = 4 with the reset set (W = {base[0].window}, I = {base[0].iterations}) the windowed decoder "
            f"reaches a BER of 1e-4 {interval_text(low, high)} dB after the "
            f"sum-product decoder, so it {outcome_text(low, high)} the required {TARGET_GAP_DB} dB."
        )
    measured = [e for e in wide[1:] if e[2] is not None]
    if measured:
        config, _, gap = min(measured, key=lambda e: e[2][1])[:3]
        verdict += (
            f" The smallest gap at J = 4 is {interval_text(*gap)} dB, with W = {config.window}, "
            f"I = {config.iterations}, D = {config.delay}, β = {config.beta} and scale {config.scale:g}."
        )

    def siblings(key):
        """Windowed J = 4 rows that differ from the reset set in key alone, with a crossing."""
        fields = [k for k in ("window", "iterations", "delay", "beta", "scale") if k != key]
        base_config = wide[1][0]
        return [
            e for e in wide[1:]
            if e[1] is not None and all(getattr(e[0], k) == getattr(base_config, k) for k in fields)
        ]

    betas = siblings("beta")
    if len(betas) > 1:
        best = min(betas, key=lambda e: e[1][1])[0]
        verdict += f" Of the {len(betas)} offsets tried, β = {best.beta} gives the lowest crossing."
    scales = siblings("scale")
    if len(scales) > 1:
        best = min(scales, key=lambda e: e[1][1])
        close = sorted(e[0].scale for e in scales if e[1][1] - best[1][0] <= SCALE_TIE_DB)
        names = [f"{s:g}" for s in close]
        listed = names[0] if len(names) == 1 else ", ".join(names[:-1]) + " and " + names[-1]
        verdict += (
            f" Of the {len(scales)} scales tried, the lowest crossing is at scale {best[0].scale:g}, and "
            f"{'scale' if len(names) == 1 else 'scales'} {listed} {'lies' if len(names) == 1 else 'lie'} within {SCALE_TIE_DB} dB of it."
        )
    base_config = wide[1][0]
    for config, _, gap, *_ in wide[2:]:
        if (config.window, config.iterations) == (base_config.window, base_config.iterations) or gap is None:
            continue
        if any(getattr(config, k) != getattr(base_config, k) for k in ("delay", "beta", "scale")):
            continue
        low, high = gap
        verdict += (
            f" With W = {config.window} and I = {config.iterations} the gap is {interval_text(low, high)} dB, "
            f"so that setting {outcome_text(low, high)} the required {TARGET_GAP_DB} dB."
        )

    base = narrow[1]
    if base[2] is None:
        narrow_verdict = (
            "At J = 3 one of the two decoders did not reach a BER of 1e-4 in the range run, so the gap of the "
            "reset set on the (3,6) code is not known."
        )
    else:
        low, high = base[2]
        narrow_verdict = (
            f"At J = 3 with the reset set the windowed decoder reaches a BER of 1e-4 {interval_text(low, high)} dB "
            f"after the sum-product decoder on the same (3,6) code, so it {outcome_text(low, high)} the required "
            f"{TARGET_GAP_DB} dB."
        )
    if wide[0][1] is not None and narrow[0][1] is not None:
        narrow_verdict += (
            f" The (3,6) sum-product decoder crosses 1e-4 at {interval_text(*narrow[0][1])} dB, against "
            f"{interval_text(*wide[0][1])} dB for the (4,8) code."
        )

    short = []
    for config, at, _, _, _, around, _ in entries:
        for x, point in around:
            if point.frame_errors < point.wanted:
                short.append((config, x, point))
    notes = ""
    if not short:
        notes += (
            f"Every crossing rests on at least {WANTED_FRAME_ERRORS} failed frames at each of the two points "
            f"around it in section 2.1, and on at least {PAIR_FRAME_ERRORS} in sections 2.2 and 2.3."
        )
    for config, x, point in short:
        row = "sum-product" if config.kind == "spa" else (
            f"W = {config.window}, I = {config.iterations}, R = {config.processors}, D = {config.delay}, "
            f"β = {config.beta}, scale {config.scale:g} windowed")
        notes += (
            f" The point at {x:.2f} dB of the J = {config.j} {row} row counts {point.frame_errors} failed "
            f"frame{'s' if point.frame_errors != 1 else ''} in {point.frames} frames, below the "
            f"{point.wanted} of the rule, because the run stops at {MAX_EXTENDED_FRAMES} frames a point."
        )
    if short:
        notes += (
            f" Every other crossing rests on at least {WANTED_FRAME_ERRORS} failed frames at each of the two "
            f"points around it in section 2.1, and on at least {PAIR_FRAME_ERRORS} in sections 2.2 and 2.3."
        )
    for reference in (wide[0], narrow[0]):
        if reference[1] is not None and reference[1][0] != reference[1][1]:
            notes += (
                f" The J = {reference[0].j} sum-product curve falls from above 1e-4 to no error within the interval "
                "given, so its crossing and the gaps to it are given as intervals."
            )
    notes = notes.strip()

    paragraphs = method_paragraphs()
    results_intro = (
        "The table below gives the Eb/N0 at which each decoder with one row processor reaches a BER of 1e-4 "
        "and the gap of every windowed row to the sum-product row of the same J. At J = 4 the first windowed "
        "row is the reset set, and each following row changes one setting. At J = 3 only the reset set is run. "
        f"Every setting of W and I in the table fits a slot of P = {SLOT} cycles at R = 1."
    )
    pair_intro = (
        f"The table below gives the same figures for two row processors (R = 2) at D = {DELAY} and scale "
        f"{dmg_channel.SCALE:g}. The reference is the sum-product row of the same J in section 2.1, and the "
        f"target is a gap of at most {TARGET_GAP_DB} dB. At J = 4 the reset set and W = 16 with I = 2 are run. "
        f"At J = 3 the reset set is run, and so are {listed_sets(STUDY_PAIR_J3)}, which fit P = {SLOT} only with "
        f"R = 2, each with β = {', '.join(str(b) for b in STUDY_PAIR_BETAS[:-1])} and {STUDY_PAIR_BETAS[-1]}. "
        f"The other sets that fit only with R = 2 are not run ({listed_sets(not_run)}). The target column reads "
        "open when the gap interval contains the target."
    )
    closing = (
        f"The page is written by ``make ber BER_ARGS=--report``, which ran for {elapsed:.0f} s on "
        f"{jobs} process{'es' if jobs != 1 else ''}."
    )

    def fill(text):
        return textwrap.fill(text, width=76, break_on_hyphens=False)

    return "\n".join(
        [
            ".. =============================================================================",
            ".. ber_study.rst : error-rate study, generated by dv/scripts/dmg_ber.py",
            ".. =============================================================================",
            "",
            "============================",
            "Deming-LDPC Error-Rate Study",
            "============================",
            "",
            "1 Method",
            "========",
            "",
            fill(paragraphs[0]),
            "",
            fill(paragraphs[1]),
            "",
            "2 Results",
            "=========",
            "",
            "2.1 One row processor",
            "---------------------",
            "",
            fill(results_intro),
            "",
            table,
            "",
            fill(verdict),
            "",
            fill(narrow_verdict),
            "",
            "2.2 Two row processors",
            "----------------------",
            "",
            fill(pair_intro),
            "",
            pair_table,
            "",
            *[part for paragraph in pair_verdicts(pairs, single) for part in (fill(paragraph), "")],
            *stopping_section(stopping, pairs, references),
            "2.4 Counts",
            "----------",
            "",
            fill(notes),
            "",
            fill(closing),
            "",
            *(punctured_section(punctured, elapsed, jobs, None) if punctured else []),
        ]
    )


HEAD = ("J", "Decoder", "W", "I", "R", "D", "β", "Scale", "Eb/N0 at 1e-4 (dB)", "Gap (dB)", "Frames", "Bit errors",
        "Frame errors")
STOPPING_HEAD = ("Set", "J", "ES", "Eb/N0 at 1e-4 (dB)", "Reference (dB)", "Gap (dB)", "0.5 dB target",
                 "Skipped at 1e-4 (%)", "Skipped 1 dB above (%)", "Frames", "Bit errors", "Frame errors")
PUNCT_HEAD = ("Member", "PM[0] to PM[3]", "Decoder", "Rate sent", "Eb/N0 at 1e-4 (dB)", "Reference (dB)", "Gap (dB)",
              "Frames", "Bit errors", "Frame errors")
PAIR_HEAD = ("Set", "J", "β", "Eb/N0 at 1e-4 (dB)", "Reference (dB)", "Gap (dB)", "0.5 dB target", "Frames", "Bit errors",
             "Frame errors")


# -----------------------------------------------------------------------------
# Model dump check
# -----------------------------------------------------------------------------
def parse_post(line):
    value = int(line, 10)
    if not -POST_MAX <= value <= POST_MAX:
        raise ValueError(line)
    return value


def check_model_dump(args):
    """Compare exit posteriors of the testbench model with the port; return 1 on any difference."""
    header, values = dmg_code.read_dump(args.dump, parse_post)
    _, llr = dmg_channel.read_frames(args.llr)
    m = dmg_code.header_int(header, "M", args.dump)
    z = dmg_code.header_z(header, m, args.dump)
    length = dmg_code.header_int(header, "L", args.dump)
    frames = dmg_code.header_int(header, "frames", args.dump)
    if llr.shape != (frames, length, COLS * z):
        raise ValueError(f"{args.llr}: shape {llr.shape} does not match the dump")
    if len(values) != frames * length * COLS * z:
        raise ValueError(f"{args.dump}: {len(values)} values, header promises {frames * length * COLS * z}")

    j = dmg_code.header_j(header, args.dump)
    table, period = dmg_code.header_table(header, m, args.dump, args.table_file, z, j)
    setting = {}
    for key, default in (("W", WINDOW), ("I", ITERATIONS), ("P", SLOT), ("D", DELAY), ("beta", BETA)):
        setting[key] = dmg_code.header_int(header, key, args.dump) if key in header else default

    # R has no default, because the model takes it from its build
    setting["R"] = dmg_code.header_int(header, "R", args.dump)
    if setting["R"] not in (1, 2):
        raise ValueError(f"{args.dump}: R = {setting['R']} is neither 1 nor 2")

    # ES of every frame, 0 for a dump without it. A dump with ES = 1 in some
    # frame must give its issued and skipped row blocks.
    stops = header_list(header, "ES", frames, args.dump, [0])
    if any(v not in (0, 1) for v in stops):
        raise ValueError(f"{args.dump}: ES {stops} is not 0 or 1")
    model_counts = {key: header_list(header, key, frames, args.dump, None) for key in ("issued", "skipped")}
    if any(stops) and None in model_counts.values():
        raise ValueError(f"{args.dump}: ES = 1 without the issued and skipped row blocks of every frame")

    # The port runs on the code of circulant size Z, 2Z values a position,
    # each frame alone with its own ES
    code = dmg_code.Code(table, period, length, z, j)
    expected = np.zeros((frames, length, COLS * z), dtype=np.int64)
    port_counts = {"issued": np.zeros(frames, dtype=np.int64), "skipped": np.zeros(frames, dtype=np.int64)}
    for stop in sorted(set(stops)):
        chosen = np.array([f for f in range(frames) if stops[f] == stop])
        decoder = WindowedDecoder(code, setting["W"], setting["I"], setting["P"], setting["D"], setting["beta"], setting["R"],
                                  stop)
        counts = {}
        expected[chosen] = decoder.decode(llr[chosen], counts=counts)
        for key in port_counts:
            port_counts[key][chosen] = counts[key][0]
    got = np.array(values, dtype=np.int64).reshape(frames, length, COLS * z)
    failed = 0
    for f in range(frames):
        wrong = np.argwhere(got[f] != expected[f])
        counted = [(key, model_counts[key][f], int(port_counts[key][f])) for key in port_counts
                   if model_counts[key] is not None and model_counts[key][f] != port_counts[key][f]]
        if len(wrong):
            t, b = wrong[0]
            print(f"frame {f}: FAIL, ES = {stops[f]}, {len(wrong)} posteriors differ, first at position {t} bit {b}: "
                  f"model {got[f, t, b]}, port {expected[f, t, b]}")
        for key, model, port in counted:
            print(f"frame {f}: FAIL, ES = {stops[f]}, {key} row blocks: model {model}, port {port}")
        failed += bool(len(wrong) or counted)
    skipped = int(port_counts["skipped"].sum())
    print(f"{args.dump}: M = {m}, Z = {z}, L = {length}, T = {period}, J = {j}, {setting}, ES {stops}, "
          f"{skipped} of {skipped + int(port_counts['issued'].sum())} row blocks skipped, {frames} frames, "
          f"{frames - failed} passed, {failed} failed")
    return 1 if failed else 0


def header_list(header, key, frames, path, default):
    """Integers of a header line, one for every frame or one for all; default when the line is absent."""
    if key not in header:
        return None if default is None else default * frames
    try:
        numbers = [int(v) for v in header[key].split()]
    except ValueError as error:
        raise ValueError(f"{path}: header {key} is not a list of integers") from error
    if len(numbers) == 1:
        numbers = numbers * frames
    if len(numbers) != frames:
        raise ValueError(f"{path}: header {key} holds {len(numbers)} values for {frames} frames")
    return numbers


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def reference_flooding(h, pinned, llr, iterations, totals=False):
    """Edge-by-edge sum-product on a dense H, for the self-test only; with totals, also the last posteriors."""
    channel = np.where(pinned, SPA_CLIP, llr)
    rows, cols = np.nonzero(h)
    c2v = np.zeros(len(rows))
    for iteration in range(iterations + 1):
        total = channel.copy()
        np.add.at(total, cols, c2v)
        hard = (total < 0).astype(np.uint8)
        if iteration == iterations or not ((h @ hard) % 2).any():
            return (hard, total) if totals else hard
        half = np.tanh(np.clip(total[cols] - c2v, -SPA_CLIP, SPA_CLIP) / 2)
        update = np.zeros_like(c2v)
        for k in range(len(rows)):
            others = rows == rows[k]
            others[k] = False
            product = np.clip(np.prod(half[others]), -1 + 1e-7, 1 - 1e-7)
            update[k] = np.clip(2 * np.arctanh(product), -SPA_CLIP, SPA_CLIP)
        c2v = update


def selftest():
    import tempfile

    rng = np.random.default_rng(SEED_SELFTEST)
    failures = 0
    passes = 0

    def expect(condition, what):
        nonlocal failures, passes
        if condition:
            passes += 1
        else:
            failures += 1
            print(f"FAIL: {what}")

    # Flooding decoder against the dense reference
    for j, period, ebn0_db, iterations in ((4, 3, 1.0, 3), (4, 1, 2.0, 10), (4, 2, 0.5, 50), (3, 3, 1.0, 3), (3, 2, 0.5, 50)):
        table = rng.integers(0, 8, size=(period, DL, COLS))
        code = dmg_code.Code(table, period, 16, 8, j)
        h = np.array(code.h_gf2(), dtype=np.int64)
        llr = dmg_channel.channel_llr(rng, (4, code.n_bits), ebn0_db, code.rate)
        got = FloodingDecoder(code, iterations).decode(llr)
        expected = np.array([reference_flooding(h, code.pinned, f, iterations) for f in llr])
        expect(np.array_equal(got, expected), f"flooding decoder, J = {j}, T = {period}, {iterations} iterations")

    # Windowed decoder against the cycle-by-cycle model, one setting per row
    settings = (
        (4, 3, 16, 6, 2, 16, 5, 1, 1.5, 1),
        (4, 1, 16, 4, 3, 16, 5, 0, 2.0, 1),
        (4, 4, 17, 8, 2, 16, 5, 2, 1.0, 1),
        (4, 2, 16, 5, 2, 16, 7, 1, 1.0, 1),
        (4, 3, 16, 6, 2, 16, 4, 1, 0.5, 1),
        (4, 3, 20, 8, 8, 80, 5, 1, 1.0, 1),
        (3, 3, 16, 8, 2, 16, 5, 1, 1.5, 1),
        (3, 1, 16, 4, 3, 16, 5, 0, 1.0, 1),
        (3, 4, 17, 5, 2, 16, 7, 2, 1.0, 1),
        (3, 2, 16, 8, 4, 48, 5, 1, 0.5, 1),
        (4, 3, 16, 8, 2, 16, 5, 1, 1.5, 2),
        (4, 3, 20, 16, 2, 16, 5, 1, 1.0, 2),
        (4, 2, 17, 8, 3, 16, 5, 2, 1.0, 2),
        (4, 3, 16, 5, 2, 16, 5, 0, 2.0, 2),
        (4, 1, 16, 7, 1, 8, 5, 1, 1.0, 2),
        (4, 4, 16, 4, 2, 16, 4, 1, 1.5, 2),
        (3, 3, 20, 16, 2, 16, 5, 2, 1.0, 2),
        (3, 3, 16, 8, 3, 16, 5, 0, 1.5, 2),
        (3, 2, 17, 9, 2, 16, 7, 1, 1.0, 2),
    )
    for j, period, length, window, iterations, slot, delay, beta, ebn0_db, processors in settings:
        table = rng.integers(0, 8, size=(period, DL, COLS))
        code = dmg_code.Code(table, period, length, 8, j)
        llr = dmg_channel.quantize(dmg_channel.channel_llr(rng, (2, length, COLS * 8), ebn0_db, code.rate))
        llr[0, 0, :3] = -32
        got = WindowedDecoder(code, window, iterations, slot, delay, beta, processors).decode(llr)
        expected = np.array([reference_decode(code, f, window, iterations, slot, delay, beta, processors) for f in llr])
        expect(np.array_equal(got, expected),
               f"windowed decoder, J = {j}, T = {period} W = {window} I = {iterations} D = {delay} beta = {beta} R = {processors}")

        # The (3,6) decoder never reads entries j = 3
        if j == J_MIN:
            changed = table.copy()
            changed[:, 3, :] = (changed[:, 3, :] + 3) % 8
            other = WindowedDecoder(dmg_code.Code(changed, period, length, 8, j), window, iterations, slot, delay, beta, processors)
            expect(np.array_equal(other.decode(llr), got), f"windowed decoder at J = 3 reads entries j = 3, T = {period} R = {processors}")

    # Pair write-backs whose result depends on the order of the two additions
    # occur at high Eb/N0, where posteriors reach the rails
    table = rng.integers(0, 8, size=(3, DL, COLS))
    code = dmg_code.Code(table, 3, 24, 8, J_MAX)
    llr = dmg_channel.quantize(dmg_channel.channel_llr(rng, (2, 24, COLS * 8), 6.0, code.rate))
    got = WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2).decode(llr)
    orders = {}
    expected = np.array([reference_decode(code, f, 16, 2, 16, DELAY, BETA, 2, orders=orders) for f in llr])
    expect(np.array_equal(got, expected), "windowed decoder at 6 dB, W = 16 I = 2 R = 2")
    expect(orders.get("sensitive", 0) > 0, f"order-sensitive pair write-backs at 6 dB, {orders}")

    # Pair issue schedule by hand. W = 5, I = 2, R = 2 at P = 16: N = 3 steps,
    # S = max(3, D) = 5, so slot g issues at A + 0, 1, 2 and A + 5, 6, 7 with
    # processor 1 idle in step 2. Slot 6 holds row blocks 1 to 5 of L = 16.
    code = dmg_code.Code(np.zeros((1, DL, COLS), dtype=np.int64), 1, 16, 8, J_MAX)
    schedule = [entry for entry in WindowedDecoder(code, 5, 2, 16, DELAY, BETA, 2).issues() if entry[1] == 6]
    expect(schedule == [
        (98, 6, [(0, 1), (1, 2)]), (99, 6, [(0, 3), (1, 4)]), (100, 6, [(0, 5)]),
        (103, 6, [(0, 1), (1, 2)]), (104, 6, [(0, 3), (1, 4)]), (105, 6, [(0, 5)]),
    ], f"pair schedule, W = 5 I = 2 R = 2, slot 6: {schedule}")

    # W = 16, I = 2, R = 2: N = S = 8, steps at A to A + 7 and A + 8 to A + 15,
    # so the last step of slot g is cycle 1 of slot g + 1. Slot 20 holds row
    # blocks 4 to 15 at indices 0 to 11 (L = 16), so steps 6 and 7 are bubbles
    schedule = [entry for entry in WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2).issues() if entry[1] == 20]
    expect([entry[0] for entry in schedule] == [322, 323, 324, 325, 326, 327, 330, 331, 332, 333, 334, 335]
           and schedule[0][2] == [(0, 4), (1, 5)] and schedule[-1][2] == [(0, 14), (1, 15)],
           f"pair schedule, W = 16 I = 2 R = 2, slot 20: {schedule}")
    first = [entry for entry in WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2).issues() if entry[1] == 1]
    expect(first == [(16 + 2 + 7, 1, [(1, 0)]), (16 + 2 + 15, 1, [(1, 0)])],
           f"first issue of row block 0 on processor 1 at step 7, W = 16: {first}")

    # Pair write-back by hand, processor 0 first, each addition saturating
    post = np.array([120, -120, 100, 5, 60], dtype=np.int16).reshape(1, 1, 5)
    at = (np.zeros((1, 1), dtype=np.int64), np.zeros((1, 1), dtype=np.int64))
    land_step(post, [(*at, np.array([[0, 1, 2, 3]]), np.array([[20, -20, 30, 3]], dtype=np.int16)),
                     (*at, np.array([[0, 1, 2, 4]]), np.array([[-20, 20, 10, -62]], dtype=np.int16))])
    # sat(sat(120 + 20) - 20) = 107, sat(sat(-120 - 20) + 20) = -107,
    # sat(sat(100 + 30) + 10) = 127, 5 + 3 = 8, 60 - 62 = -2
    expect(post.reshape(-1).tolist() == [107, -107, 127, 8, -2], f"pair write-back by hand: {post.reshape(-1).tolist()}")

    # Pair reads by hand. J = 4, Z = 8, all shifts 0, so the lanes are alike
    # and lane 0 is followed. W = 4, I = 2, R = 2, P = 16, D = 5, beta = 1:
    # N = 2, S = 5. Channel (info, parity): position 0 (10, 4), 1 (-6, 20),
    # 2 (7, -9).
    #   cycle 19  row block 0 alone, r = (+3, +9); lands at 24: (13, 13)
    #   cycle 24  row block 0, q = (10, 4) again, no change
    #   cycle 35  pair 0 | 1. Block 0 no change. Block 1 first visit,
    #             q = (-6, 20, 13, 13), r = (+12, -5, -5, -5); lands at 40:
    #             position 1 (6, 15), position 0 (8, 8)
    #   cycle 40  pair 0 | 1. Block 0 q = (5, -1), r = (0, +4), delta
    #             (-3, -5). Block 1 sees no change. Lands at 45: position 0 (5, 3)
    #   cycle 50  row block 0 alone on processor 1, no change
    #   cycle 51  pair 1 | 2, both read position 0 (5, 3) and 1 (6, 15).
    #             Block 1 q = (-6, 20, 10, 8), r = (+7, -5, -5, -5), delta
    #             -5 on bit 0 of position 1 only. Block 2 first visit,
    #             q = (7, -9, 6, 15, 5, 3), r = (-2, +2, -2, -2, -2, -4).
    #             Lands at 56: position 0 (3, -1), 1 (6 - 5 - 2, 13) = (-1, 13),
    #             2 (5, -7)
    # Had block 2 seen the -5 of block 1, its minimum would be 1 and every
    # figure of cycle 56 would differ.
    llr = np.full((1, 16, COLS * 8), MAG_MAX, dtype=np.int64)
    for position, (info, parity) in enumerate(((10, 4), (-6, 20), (7, -9))):
        llr[0, position, :8] = info
        llr[0, position, 8:] = parity
    decoder = WindowedDecoder(code, 4, 2, 16, DELAY, BETA, 2)
    hand = {
        24: [13, 13, -6, 20, 7, -9],
        44: [8, 8, 6, 15, 7, -9],
        45: [5, 3, 6, 15, 7, -9],
        55: [5, 3, 6, 15, 7, -9],
        56: [3, -1, -1, 13, 5, -7],
    }
    for cycle, values in hand.items():
        seen = decoder.decode(llr, until=cycle)[0]
        for lane in (0, 5):
            got = [int(seen[t, c * 8 + lane]) for t in range(3) for c in range(COLS)]
            expect(got == values, f"pair reads by hand, cycle {cycle}, lane {lane}: {got}, expected {values}")
    expect(decoder.issues()[:8] == [(19, 1, [(1, 0)]), (24, 1, [(1, 0)]), (35, 2, [(0, 0), (1, 1)]), (40, 2, [(0, 0), (1, 1)]),
                                    (50, 3, [(1, 0)]), (51, 3, [(0, 1), (1, 2)]), (55, 3, [(1, 0)]), (56, 3, [(0, 1), (1, 2)])],
           "pair schedule of the hand case")

    # Fit rules with N = ceil(W / R) and S = max(N, D) by hand. W = 16 and
    # W = 8 with I = 3 fit P = 16 at R = 2 only (8 + 8 = 16, 2 * 5 + 5 = 15).
    # FIT_WB fails for W = 8 I = 3 at P = 15 (15 > 14) and W = 7 I = 2 at
    # P = 10 (10 > 9), FIT_SLOT for W = 16 I = 2 at P = 15 (16 > 15)
    for window, iterations, slot, processors, good in ((16, 2, 16, 2, True), (16, 1, 16, 1, False), (8, 3, 16, 2, True),
                                                       (8, 3, 16, 1, False), (8, 3, 15, 2, False), (16, 2, 15, 2, False),
                                                       (7, 2, 11, 2, True), (7, 2, 10, 2, False), (17, 1, 16, 2, False),
                                                       (8, 2, 16, 3, False)):
        try:
            WindowedDecoder(code, window, iterations, slot, DELAY, BETA, processors)
            fits = True
        except ValueError:
            fits = False
        expect(fits == good, f"fit of W = {window} I = {iterations} P = {slot} R = {processors}")

    # At P = 16 one processor fits W = 4 and 5 at I = 3 (2 * 5 + 5 = 15) and
    # no W above 8. Two fit W up to 10 at I = 3 (2 * 5 + 5) and none at I = 4
    # (3 * 5 + 2 = 17)
    expect(pair_only_sets() == [(w, 1) for w in range(9, 17)] + [(w, 2) for w in range(9, 17)] + [(w, 3) for w in range(6, 11)],
           f"sets that fit P = 16 with two row processors only: {pair_only_sets()}")

    # Both decoders recover noisy codewords of the reference encoder of each protograph
    for j in (J_MAX, J_MIN):
        table, period = (dmg_code.load_shipped if j == J_MAX else dmg_code.load_recommended)(32)
        code = dmg_code.Code(table, period, 32, 32, j)
        info = rng.integers(0, 2, size=(4, 32 - code.tails, 32))
        words = dmg_code.encode(table, period, 32, 32, info, j).reshape(4, 32, COLS * 32)
        noise = dmg_channel.channel_llr(rng, words.shape, 4.0, code.rate)
        llr = np.where(words == 1, -noise, noise)
        hard = (WindowedDecoder(code).decode(dmg_channel.quantize(llr)) < 0).astype(np.uint8)
        expect(np.array_equal(hard, words), f"windowed decoder recovers codewords at 4 dB, J = {j}")
        flooding = FloodingDecoder(code).decode(llr.reshape(4, -1)).reshape(words.shape)
        expect(np.array_equal(flooding, words), f"flooding decoder recovers codewords at 4 dB, J = {j}")
        expect(code.syndrome_index(words.reshape(4, -1)).sum() == 0, f"codewords of the encoder satisfy H, J = {j}")

    # Dump check passes a true dump and fails a changed or unparsed one, a wrong
    # J or R, and a dump without R
    with tempfile.TemporaryDirectory() as folder:
        llr_path = pathlib.Path(folder) / "llr.hex"
        dump_path = pathlib.Path(folder) / "post.txt"
        llr = dmg_channel.frames_llr(32, 16, 2, 2.0, SEED_SELFTEST)
        dmg_channel.write_frames(llr_path, llr, 32, 16, 2.0, SEED_SELFTEST, dmg_channel.SCALE)
        arguments = argparse.Namespace(dump=str(dump_path), llr=str(llr_path), table_file=str(dmg_code.SHIPPED_FILE))
        table, period = dmg_code.load_shipped(32)
        entries = " ".join(str(v) for v in table.reshape(-1))
        for j, processors in ((J_MAX, 1), (J_MIN, 1), (J_MAX, 2), (J_MIN, 2)):
            code = dmg_code.Code(table, period, 16, 32, j)
            posteriors = WindowedDecoder(code, processors=processors).decode(llr).reshape(-1)
            other = WindowedDecoder(code, processors=3 - processors).decode(llr).reshape(-1)
            expect(not np.array_equal(posteriors, other), f"R = 1 and R = 2 differ on the dump frames, J = {j}")
            plain = f"// M 32\n// L 16\n// frames 2\n// W {WINDOW}\n// I {ITERATIONS}\n// P {SLOT}\n// R {processors}\n"
            listed = f"// M = 32\n// R = {processors}\n// W = {WINDOW}\n// I = {ITERATIONS}\n// D = {DELAY}\n// P = {SLOT}\n"
            listed += f"// L = 16\n// T = {period}\n// S = {entries}\n// frames = 2\n"
            own = f"// J = {j}\n"
            without = plain.replace(f"// R {processors}\n", "")
            cases = (
                ("no", plain + own, None, True),
                ("no, model header", listed + own, None, True),
                ("no J line", plain, None, j == J_MAX),
                ("other J", plain + f"// J = {J_MIN + J_MAX - j}\n", None, False),
                ("J out of range", plain + "// J = 5\n", None, False),
                ("no R line", without + own, None, False),
                ("other R", without + f"// R {3 - processors}\n" + own, None, False),
                ("R out of range", without + "// R 3\n" + own, None, False),
                ("value", plain + own, "value", False),
                ("line", plain + own, "line", False),
            )
            for what, header, change, good in cases:
                values = [str(v) for v in posteriors]
                if change == "value":
                    values[700] = str(int(values[700]) + 1)
                if change == "line":
                    values[5] = "x"
                dump_path.write_text(header + "\n".join(values) + "\n")
                try:
                    result = check_model_dump(arguments) == 0
                except ValueError:
                    result = False
                expect(result == good, f"dump check, J = {j}, R = {processors}, {what} change")

    # Dump check at Z = M/2 and M/4: channel files and dumps of 2Z values a
    # position, and the slot of 8 cycles that Q = 2 allows
    with tempfile.TemporaryDirectory() as folder:
        llr_path = pathlib.Path(folder) / "llr_z.hex"
        dump_path = pathlib.Path(folder) / "post_z.txt"
        arguments = argparse.Namespace(dump=str(dump_path), llr=str(llr_path), table_file=str(dmg_code.SHIPPED_FILE))
        for z, window, iterations, slot, processors in ((16, 4, 1, 8, 1), (8, 6, 2, 16, 1), (8, 16, 2, 16, 2), (16, 7, 1, 8, 2)):
            period = 2
            table = rng.integers(0, z, size=(period, DL, COLS))
            entries = " ".join(str(v) for v in table.reshape(-1))
            llr = dmg_channel.frames_llr(32, 16, 2, 2.0, SEED_SELFTEST + z, z=z)
            dmg_channel.write_frames(llr_path, llr, 32, 16, 2.0, SEED_SELFTEST + z, dmg_channel.SCALE, z)
            code = dmg_code.Code(table, period, 16, z, J_MAX)
            posteriors = WindowedDecoder(code, window, iterations, slot, processors=processors).decode(llr)
            expected = np.array([reference_decode(code, f, window, iterations, slot, DELAY, BETA, processors) for f in llr])
            expect(np.array_equal(posteriors, expected), f"windowed decoder at Z = {z}, P = {slot}, R = {processors}")
            header = f"// M = 32\n// R = {processors}\n// Z = {z}\n// W = {window}\n// I = {iterations}\n// P = {slot}\n// L = 16\n"
            header += f"// T = {period}\n// S = {entries}\n// J = {J_MAX}\n// frames = 2\n"
            cases = (
                ("no", header, posteriors.reshape(-1), True),
                ("no Z line", header.replace(f"// Z = {z}\n", ""), posteriors.reshape(-1), False),
                ("other Z", header.replace(f"// Z = {z}\n", f"// Z = {2 * z}\n"), posteriors.reshape(-1), False),
                ("value", header, np.where(np.arange(posteriors.size) == 37, posteriors.reshape(-1) + 1, posteriors.reshape(-1)), False),
            )
            for what, text, values, good in cases:
                dump_path.write_text(text + "\n".join(str(v) for v in values) + "\n")
                try:
                    result = check_model_dump(arguments) == 0
                except ValueError:
                    result = False
                expect(result == good, f"dump check at Z = {z}, R = {processors}, {what} change")

    # Dump check with early stopping: ES per frame or one for all, and the
    # issued and skipped row blocks of every frame
    with tempfile.TemporaryDirectory() as folder:
        llr_path = pathlib.Path(folder) / "llr_es.hex"
        dump_path = pathlib.Path(folder) / "post_es.txt"
        arguments = argparse.Namespace(dump=str(dump_path), llr=str(llr_path), table_file=str(dmg_code.SHIPPED_FILE))
        table, period = dmg_code.load_shipped(32)
        entries = " ".join(str(v) for v in table.reshape(-1))
        code = dmg_code.Code(table, period, 16, 32, J_MAX)
        llr = dmg_channel.frames_llr(32, 16, 3, 4.0, SEED_SELFTEST)
        dmg_channel.write_frames(llr_path, llr, 32, 16, 4.0, SEED_SELFTEST, dmg_channel.SCALE)
        stops = (1, 0, 1)
        posteriors, issued, skipped = [], [], []
        for f, stop in enumerate(stops):
            counts = {}
            posteriors.append(WindowedDecoder(code, 8, 4, 32, DELAY, BETA, 2, stop).decode(llr[f : f + 1], counts=counts)[0])
            issued.append(int(counts["issued"][0, 0]))
            skipped.append(int(counts["skipped"][0, 0]))
        expect(skipped[0] > 0 and skipped[1] == 0, f"dump frames at 4 dB skip with ES = 1 only: {skipped}")
        header = f"// M = 32\n// R = 2\n// W = 8\n// I = 4\n// P = 32\n// L = 16\n// T = {period}\n// S = {entries}\n"
        header += f"// J = {J_MAX}\n// frames = 3\n"
        listed = f"// ES = {' '.join(map(str, stops))}\n"
        counted = f"// issued = {' '.join(map(str, issued))}\n// skipped = {' '.join(map(str, skipped))}\n"
        wrong = f"// issued = {' '.join(map(str, issued))}\n// skipped = {skipped[0] - 1} {skipped[1]} {skipped[2]}\n"
        cases = (
            ("per frame", header + listed + counted, True),
            ("ES = 0 for all", header + "// ES = 0\n", False),
            ("ES = 1 for all", header + "// ES = 1\n" + counted, False),
            ("no ES line", header + counted, False),
            ("no counts", header + listed, False),
            ("wrong skip count", header + listed + wrong, False),
            ("two ES values for three frames", header + "// ES = 1 0\n" + counted, False),
        )
        for what, text, good in cases:
            dump_path.write_text(text + "\n".join(str(v) for v in np.array(posteriors).reshape(-1)) + "\n")
            try:
                result = check_model_dump(arguments) == 0
            except ValueError:
                result = False
            expect(result == good, f"dump check with early stopping, {what}")

    # Early stopping against the cycle-by-cycle model, alone and in streams
    # of frames back to back with ES set and clear
    stopping_settings = (
        (4, 3, 16, 16, 2, 16, 2, 3.5, (1,)),
        (3, 2, 16, 16, 3, 32, 2, 4.0, (1,)),
        (4, 1, 17, 8, 4, 32, 1, 4.0, (1,)),
        (4, 3, 16, 9, 3, 32, 2, 5.0, (1,)),
        (3, 3, 16, 8, 3, 16, 2, 4.0, (1,)),
        (4, 2, 16, 16, 2, 16, 2, 4.0, (1, 0)),
        (4, 3, 16, 16, 2, 16, 2, 5.0, (0, 1, 1)),
        (3, 3, 16, 7, 3, 24, 2, 4.5, (1, 0, 1)),
    )
    for j, period, length, window, iterations, slot, processors, ebn0_db, stops in stopping_settings:
        table = rng.integers(0, 8, size=(period, DL, COLS))
        code = dmg_code.Code(table, period, length, 8, j)
        llr = dmg_channel.quantize(dmg_channel.channel_llr(rng, (2, len(stops) * length, COLS * 8), ebn0_db, code.rate))
        counts = {}
        got = WindowedDecoder(code, window, iterations, slot, DELAY, BETA, processors, stops).decode(llr, counts=counts)
        for f in range(2):
            expected_counts = {}
            expected = reference_decode(code, llr[f], window, iterations, slot, DELAY, BETA, processors, early_stop=stops,
                                        counts=expected_counts)
            seen = {key: counts[key][:, f].tolist() for key in ("issued", "skipped")}
            expect(np.array_equal(got[f], expected) and seen == expected_counts,
                   f"early stopping, J = {j} W = {window} I = {iterations} P = {slot} R = {processors} ES {stops}, frame {f}: "
                   f"{seen}, expected {expected_counts}")
        expect(sum(counts["skipped"].sum(axis=1)) > 0, f"early stopping skips something, W = {window} I = {iterations} ES {stops}")

    # Noise-free frame at the reset set. Row block b runs pass 0 and pass 1
    # of its first slot (A + 3 and A + 8 of slot b + 1, the second before the
    # flags of the first are known at A + 9) and pass 1 of its second slot
    # (A + 8 of slot b + 2), where its pair partner b + 1 has its first visit
    # at A + 3, inside [c − F, c − D]. Its other 13 issues of 16 are skipped.
    code = dmg_code.Code(np.zeros((1, DL, COLS), dtype=np.int64), 1, 32, 8, J_MAX)
    strong = np.full((1, 32, COLS * 8), MAG_MAX, dtype=np.int64)
    decoder = WindowedDecoder(code, WINDOW, ITERATIONS, SLOT, DELAY, BETA, 2, 1)

    def runs(trace, row):
        return sorted(cycle for cycle, other, _, _, visit in trace["visits"] if other == row and visit[0])

    def skips(trace, row):
        return sorted(cycle for cycle, _, _, other, _ in trace["skipped"] if other == row)

    quiet = {}
    counts = {}
    decoder.decode(strong, counts=counts, trace=quiet)
    expect(not any(u[0] or c[0] for _, _, u, c, _ in quiet["visits"]), "noise-free frame: no visit disturbs")
    for row in range(4, 28):
        hand = [(row + 1) * SLOT + ISSUE_A + 3, (row + 1) * SLOT + ISSUE_A + 8, (row + 2) * SLOT + ISSUE_A + 8]
        expect(runs(quiet, row) == hand and len(skips(quiet, row)) == 13,
               f"noise-free reset set, row block {row}: runs at {runs(quiet, row)}, expected {hand}, "
               f"{len(skips(quiet, row))} of 16 skipped")
    reference_counts = {}
    reference_decode(code, strong[0], WINDOW, ITERATIONS, SLOT, DELAY, BETA, 2, early_stop=1, counts=reference_counts)
    expect(reference_counts == {key: counts[key][:, 0].tolist() for key in counts},
           f"noise-free reset set, counts {counts} against the cycle-by-cycle model {reference_counts}")

    # A disturbing neighbour clears. Bit 0 of the information column of
    # position 20 is −31, so the first visit of row block 20 (A + 3 of slot
    # 21) reads an odd sign parity and disturbs. Its flags are known at A + 9
    # and clear row blocks 17 to 19, whose visits before that cycle cannot
    # gain again (rule 2), so their issues at A + 1 and A + 2 of slot 22 run,
    # where the noise-free frame skips them.
    noisy = strong.copy()
    noisy[0, 20, 0] = -MAG_MAX
    trace = {}
    decoder.decode(noisy, trace=trace)
    first = 21 * SLOT + ISSUE_A + 3
    expect([u[0] for cycle, row, u, _, _ in trace["visits"] if (cycle, row) == (first, 20)] == [True],
           "first visit of row block 20 reads an unsatisfied check")
    for row, step in ((17, 1), (18, 2), (19, 2)):
        cycle = 22 * SLOT + ISSUE_A + step
        expect(cycle in runs(trace, row) and cycle in skips(quiet, row),
               f"row block {row} runs at cycle {cycle} after its neighbour 20 disturbed")
    expect(len(skips(trace, 8)) == 13, "row block 8 is far from the error and skips 13 of 16")
    got = decoder.decode(noisy)
    reference_counts = {}
    expected = reference_decode(code, noisy[0], WINDOW, ITERATIONS, SLOT, DELAY, BETA, 2, early_stop=1, counts=reference_counts)
    counts = {}
    decoder.decode(noisy, counts=counts)
    expect(np.array_equal(got[0], expected) and reference_counts == {key: counts[key][:, 0].tolist() for key in counts},
           f"disturbing neighbour against the cycle-by-cycle model: {counts}, {reference_counts}")

    # Flags of a row block that left the window are dropped. W = 16, I = 2,
    # R = 2 at P = 16: N = S = 8. Two posteriors of 0 in lane 3 of position 5
    # stay 0, because every message of that check has magnitude 0, so every
    # visit of row blocks 5 to 8 disturbs. Row block 11 has one of them as a
    # neighbour, row block 8. In slot 24, row block 8 sits at index 0 and
    # visits at A and A + 8. The flags of the second are known at cycle 0 of
    # slot 25, when row block 8 leaves, so they are dropped, while those of
    # its pass 1 in slot 23, known at cycle 0 of slot 24, are kept. Row block
    # 11 runs at A + 1 and A + 9 of slot 24, gains its bit from the second
    # visit at cycle 1 of slot 25 and skips at A + 1 of slot 25. With L = 32
    # no row block of the frame is near the tail.
    code = dmg_code.Code(np.zeros((1, DL, COLS), dtype=np.int64), 1, 32, 8, J_MAX)
    decoder = WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2, 1)
    zeros = np.full((1, 32, COLS * 8), MAG_MAX, dtype=np.int64)
    zeros[0, 5, 3] = 0
    zeros[0, 5, 8 + 3] = 0
    trace = {}
    posteriors = decoder.decode(zeros, trace=trace)
    leaving = [(u[0], c[0]) for cycle, row, u, c, _ in trace["visits"] if (cycle, row) == (24 * 16 + ISSUE_A + 8, 8)]
    expect(leaving == [(True, True)], f"pass 1 of row block 8 in slot 24 disturbs: {leaving}")
    expect(all(u[0] and c[0] for _, row, u, c, _ in trace["visits"] if 5 <= row <= 8),
           "every visit of row blocks 5 to 8 reads a 0 and writes a 0")
    kept = [24 * 16 + ISSUE_A + 1, 24 * 16 + ISSUE_A + 9]
    expect(set(kept) <= set(runs(trace, 11)), f"row block 11 runs at {kept}: {runs(trace, 11)}")
    expect(25 * 16 + ISSUE_A + 1 in skips(trace, 11), f"row block 11 skips at A + 1 of slot 25: {skips(trace, 11)}")
    expect(posteriors[0, 5, 3] == 0 and posteriors[0, 5, 8 + 3] == 0 and (posteriors >= 0).all(),
           f"posteriors of 0 stay 0 and the frame decodes: {posteriors[0, 5, 3]}")
    reference_counts = {}
    expected = reference_decode(code, zeros[0], 16, 2, 16, DELAY, BETA, 2, early_stop=1, counts=reference_counts)
    counts = {}
    decoder.decode(zeros, counts=counts)
    expect(np.array_equal(posteriors[0], expected) and reference_counts == {key: counts[key][:, 0].tolist() for key in counts},
           f"dropped flags against the cycle-by-cycle model: {counts}, {reference_counts}")

    # A posterior of exactly 0 read by a visit makes it unsatisfied, while +1
    # does not. Lane 3 of the information column of position 5 holds the
    # value, and the first visit of row block 5 is at A + 3 of slot 6.
    for value, disturbs in ((1, False), (0, True)):
        single = np.full((1, 32, COLS * 8), MAG_MAX, dtype=np.int64)
        single[0, 5, 3] = value
        trace = {}
        WindowedDecoder(code, WINDOW, ITERATIONS, SLOT, DELAY, BETA, 2, 1).decode(single, trace=trace)
        seen = [bool(u[0] or c[0]) for cycle, row, u, c, _ in trace["visits"] if (cycle, row) == (6 * SLOT + ISSUE_A + 3, 5)]
        expect(seen == [disturbs], f"first visit of row block 5 with {value} in lane 3 disturbs: {seen}")

    # A write of exactly 0 raises the changed flag with no sign change, and
    # so does a lane that holds 0 and receives a delta of 0
    post = np.array([5, 40, 0], dtype=np.int16).reshape(1, 1, 3, 1)
    at = (np.zeros((1, 1), dtype=np.int64), np.zeros((1, 1), dtype=np.int64))
    moved = land_step(post, [(*at, np.array([[0, 1]]), np.array([[-5, 3]], dtype=np.int16)[..., None])], flags=True)
    expect(post.reshape(-1).tolist() == [0, 43, 0] and [bool(v[0]) for v in moved] == [True],
           f"write of 5 − 5 = 0 raises the changed flag: {post.reshape(-1).tolist()}, {moved}")
    moved = land_step(post, [(*at, np.array([[1]]), np.array([[-3]], dtype=np.int16)[..., None]),
                             (*at, np.array([[2]]), np.array([[0]], dtype=np.int16)[..., None])], flags=True)
    expect(post.reshape(-1).tolist() == [0, 40, 0] and [bool(v[0]) for v in moved] == [False, True],
           f"a lane left at 0 raises the changed flag of its writer only: {post.reshape(-1).tolist()}, {moved}")

    # A pair's shared posterior is compared once, before and after both
    # deltas, and counts for both row blocks
    post = np.array([3, 40], dtype=np.int16).reshape(1, 1, 2, 1)
    moved = land_step(post, [(*at, np.array([[0, 1]]), np.array([[-5, 0]], dtype=np.int16)[..., None]),
                             (*at, np.array([[0]]), np.array([[2]], dtype=np.int16)[..., None])], flags=True)
    expect(post.reshape(-1).tolist() == [0, 40] and [bool(v[0]) for v in moved] == [True, True],
           f"pair write of 3 − 5 + 2 = 0 raises both changed flags: {post.reshape(-1).tolist()}, {moved}")
    post = np.array([3, 40], dtype=np.int16).reshape(1, 1, 2, 1)
    moved = land_step(post, [(*at, np.array([[0, 1]]), np.array([[-5, 0]], dtype=np.int16)[..., None]),
                             (*at, np.array([[0]]), np.array([[4]], dtype=np.int16)[..., None])], flags=True)
    expect(post.reshape(-1).tolist() == [2, 40] and [bool(v[0]) for v in moved] == [False, False],
           f"pair write of 3 − 5 + 4 = 2 keeps the sign for both: {post.reshape(-1).tolist()}, {moved}")

    # Frames back to back, frame 0 with ES = 1 and frame 1 with ES = 0. One
    # processor skips while the other issues in some step, and frame 1
    # decodes as it does alone.
    code = dmg_code.Code(np.zeros((1, DL, COLS), dtype=np.int64), 1, 16, 8, J_MAX)
    strong = np.full((1, 16, COLS * 8), MAG_MAX, dtype=np.int64)
    stream = np.concatenate([strong, strong], axis=1)
    trace = {}
    counts = {}
    decoder = WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2, (1, 0))
    posteriors = decoder.decode(stream, counts=counts, trace=trace)
    issued_cycles = {cycle for cycle, _, _, _, visit in trace["visits"] if visit[0]}
    expect(any(cycle in issued_cycles for cycle, _, _, _, _ in trace["skipped"]), "one processor skips and the other issues")
    alone = WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2).decode(strong)
    expect(np.array_equal(posteriors[:, 16:], alone) and int(counts["skipped"][1].sum()) == 0
           and int(counts["skipped"][0].sum()) > 0, f"frame with ES = 0 after a frame with ES = 1: {counts}")
    plain = WindowedDecoder(code, 16, 2, 16, DELAY, BETA, 2, (0, 0)).decode(stream)
    expect(np.array_equal(plain, np.concatenate([alone, alone], axis=1)), "frames back to back with ES = 0 decode as alone")
    for window, iterations, processors in ((16, 2, 2), (8, 2, 2), (16, 1, 2), (8, 1, 1)):
        counts = {}
        plain = WindowedDecoder(code, window, iterations, 16, DELAY, BETA, processors).decode(strong)
        stopped = WindowedDecoder(code, window, iterations, 16, DELAY, BETA, processors, 1).decode(strong, counts=counts)
        expect(int(counts["skipped"].sum()) > 0 and np.array_equal(stopped < 0, plain < 0),
               f"noise-free frame skips and keeps its decisions, W = {window} I = {iterations} R = {processors}: {counts}")

    # Review cases L7 and L13 in seeded frames at 4 dB. Some visits read
    # satisfied checks and turn a hard decision, others read an unsatisfied
    # check and turn none. Either kind disturbs, so the first issue of its row
    # block after its flags are known runs (rule 1), when the row block is
    # still in the window then.
    table, period = dmg_code.load_shipped(32)
    code = dmg_code.Code(table, period, 24, 32, J_MAX)
    seeded = np.random.default_rng([SEED_SELFTEST, 7])
    llr = dmg_channel.quantize(dmg_channel.channel_llr(seeded, (16, 24, COLS * 32), 4.0, code.rate))
    decoder = WindowedDecoder(code, 8, 4, 32, DELAY, BETA, 2, 1)
    trace = {}
    decoder.decode(llr, trace=trace)
    issues = {}
    for cycle, _, _, rows in decoder.schedule():
        for _, row in rows:
            issues.setdefault(row, []).append(cycle)
    seen_skips = {(cycle, row, frame) for cycle, _, _, row, frames in trace["skipped"] for frame in frames}
    kinds = {"read satisfied, decision turned": 0, "read unsatisfied, no decision turned": 0}
    checked = 0
    wrong = 0
    for cycle, row, unsatisfied, moved, visit in trace["visits"]:
        known = cycle + SETTLE_F
        for frame in np.nonzero(visit & (unsatisfied | moved))[0]:
            kinds["read satisfied, decision turned"] += bool(moved[frame] and not unsatisfied[frame])
            kinds["read unsatisfied, no decision turned"] += bool(unsatisfied[frame] and not moved[frame])
            later = [c for c in issues[row] if c > known]
            if decoder.in_window(row, known) and later:
                checked += 1
                wrong += (later[0], row, frame) in seen_skips
    expect(all(kinds.values()) and checked > 0 and wrong == 0 and seen_skips,
           f"L7 and L13: {kinds}, {checked} next issues after a disturb, {wrong} of them skipped, {len(seen_skips)} skips")

    # Nested family against the tables of the Codec Specification, section
    # 13.5: masks at Z = M, smallest P for every Q, and the sent rate
    spec_masks = ((0x00, 0x00, 0x00, 0x00), (0x02, 0x01, 0x02, 0x01), (0x0A, 0x05, 0x0A, 0x05),
                  (0x2A, 0x15, 0x2A, 0x15), (0xAA, 0x55, 0xAA, 0x55))
    spec_slots = {1: (8, 8, 8, 8, 8), 2: (8, 8, 8, 8, 8), 3: (12, 12, 11, 10, 9), 4: (16, 15, 14, 13, 12)}
    spec_rates = ("0.488", "0.521", "0.560", "0.604", "0.656")
    table, period = dmg_code.load_shipped(STUDY_M)
    study = dmg_code.Code(table, period, STUDY_L, STUDY_M, J_MAX)
    for member in STUDY_MEMBERS:
        expect(family_masks(member) == spec_masks[member], f"member {member} masks {masks_text(family_masks(member))}")
        expect(f"{sent_rate(study, family_masks(member)):.3f}" == spec_rates[member], f"member {member} sent rate")
        for quarters, slots in spec_slots.items():
            smallest = next(slot for slot in range(8, 256) if fits_beats(family_masks(member, quarters), quarters, slot))
            expect(smallest == slots[member], f"member {member} Q = {quarters}: smallest P {smallest}, spec {slots[member]}")
    expect(not fits_beats((0xFF, 0, 0, 0), 4, 16) and fits_beats((0x7F, 0, 0, 0), 4, 16)
           and not fits_beats((0x0F, 0, 0, 0), 2, 16) and not fits_beats(spec_masks[4], 4, 11),
           "PUNCT_ALL at 2Q beats, mask bits at and above 2Q ignored, FIT_BEATS at P = 11 for member 4")

    # Punctured bits by hand: Z = 16 at Q = 4 is 2 lanes a beat
    def by_hand(length, z, masks, quarters):
        lanes = z // (2 * quarters)
        expected = np.zeros((length, COLS * z), dtype=bool)
        for t in range(length):
            for n in range(8):
                if n < 2 * quarters and masks[t % 4] >> n & 1:
                    for lane in range(lanes):
                        expected[t, z + n * lanes + lane] = True
        return expected

    for masks, z, quarters in ((spec_masks[4], 16, 4), ((0x81, 0x7E, 0x00, 0x3C), 16, 4), ((0x35, 0x0A, 0x01, 0x20), 12, 3)):
        expect(np.array_equal(punctured_bits(20, z, masks, quarters), by_hand(20, z, masks, quarters)),
               f"punctured bits of {masks_text(masks)}, Z = {z}, Q = {quarters}")

    # Punctured windowed decoder against the cycle-by-cycle model fed with
    # LLR 0 on every punctured bit, at the smallest P of the masks
    for j, length, window, iterations, slot, processors, masks, ebn0_db in (
            (4, 20, 8, 2, 12, 2, spec_masks[4], 3.0),
            (4, 17, 6, 2, 14, 1, spec_masks[2], 2.0),
            (3, 20, 16, 2, 16, 2, (0x81, 0x7E, 0x00, 0x3C), 2.5)):
        table = rng.integers(0, 16, size=(3, DL, COLS))
        code = dmg_code.Code(table, 3, length, 16, j)
        llr = dmg_channel.quantize(dmg_channel.channel_llr(rng, (2, length, COLS * 16), ebn0_db, code.rate))
        zeroed = np.where(by_hand(length, 16, masks, 4), 0, llr)
        decoder = WindowedDecoder(code, window, iterations, slot, DELAY, BETA, processors, masks=masks)
        got = decoder.decode(llr)
        expected = np.array([reference_decode(code, f, window, iterations, slot, DELAY, BETA, processors) for f in zeroed])
        expect(np.array_equal(got, expected), f"punctured windowed decoder, PM {masks_text(masks)} P = {slot} R = {processors}")
        garbage = np.where(by_hand(length, 16, masks, 4), -MAG_MAX, llr)
        expect(np.array_equal(decoder.decode(garbage), got), f"punctured channel LLRs are not read, PM {masks_text(masks)}")
        punctured = by_hand(length, 16, masks, 4)
        expect((got[:, punctured] != 0).any(), f"row updates give punctured bits values, PM {masks_text(masks)}")

    # Member 4 at the reset set decodes alike at P = 12 and P = 16, and masks
    # of 0 give the decoder without masks
    table, period = dmg_code.load_shipped(32)
    code = dmg_code.Code(table, period, 24, 32, J_MAX)
    llr = dmg_channel.quantize(dmg_channel.channel_llr(rng, (8, 24, COLS * 32), 2.5, sent_rate(code, spec_masks[4])))
    short_slot = WindowedDecoder(code, WINDOW, ITERATIONS, 12, DELAY, BETA, 2, masks=spec_masks[4]).decode(llr)
    long_slot = WindowedDecoder(code, WINDOW, ITERATIONS, 16, DELAY, BETA, 2, masks=spec_masks[4]).decode(llr)
    expect(np.array_equal(short_slot, long_slot) and (short_slot < 0).any(), "member 4 at the reset set, P = 12 and 16")
    plain = WindowedDecoder(code, WINDOW, ITERATIONS, 16, DELAY, BETA, 2).decode(llr)
    unmasked = WindowedDecoder(code, WINDOW, ITERATIONS, 16, DELAY, BETA, 2, masks=spec_masks[0]).decode(llr)
    expect(np.array_equal(plain, unmasked), "masks of 0 give the windowed decoder without masks")
    float_llr = dmg_channel.channel_llr(rng, (4, code.n_bits), 1.5, code.rate)
    expect(np.array_equal(FloodingDecoder(code, 10).decode(float_llr), FloodingDecoder(code, 10, spec_masks[0]).decode(float_llr)),
           "masks of 0 give the flooding decoder without masks")

    # Punctured flooding decoder against the dense reference
    table = rng.integers(0, 8, size=(2, DL, COLS))
    code = dmg_code.Code(table, 2, 16, 8, J_MAX)
    h = np.array(code.h_gf2(), dtype=np.int64)
    # Punctured parity bits of the last positions, which few checks join, can
    # stay below the float32 floor of 1e-7, where the decoder takes a message
    # as 0 and the float64 reference does not. Bits of the reference below
    # 1e-6 and not exactly 0 are left out, at most a tenth of the bits.
    for masks, ebn0_db in ((spec_masks[4], 2.0), ((0x81, 0x7E, 0x00, 0x3C), 2.0), (spec_masks[4], 4.0)):
        llr = dmg_channel.channel_llr(rng, (4, code.n_bits), ebn0_db, code.rate)
        zeroed = np.where(by_hand(16, 8, masks, 4).reshape(-1), 0.0, llr)
        got = FloodingDecoder(code, 20, masks).decode(llr)
        reference = [reference_flooding(h, code.pinned, f, 20, totals=True) for f in zeroed]
        expected = np.array([hard for hard, _ in reference])
        decided = np.array([(np.abs(total) >= 1e-6) | (total == 0) for _, total in reference])
        expect(np.array_equal(got[decided], expected[decided]) and (~decided).sum() <= decided.size // 10,
               f"punctured flooding decoder, PM {masks_text(masks)} at {ebn0_db} dB, {(~decided).sum()} bits left out")

    # A punctured study row end to end at a high Eb/N0: random words, noise
    # at the sent rate, no bit error
    table, period = dmg_code.load_shipped(32)
    code = dmg_code.Code(table, period, 24, 32, J_MAX)
    for kind in ("spa", "fixed"):
        config = Config(kind, processors=2, masks=spec_masks[4], member=4, random_words=True)
        point = measure(code, config.decoder(code), 6.0, 0, 1, True, config.rate(code))
        expect(point.frames == BATCH and point.bits == BATCH * 21 * 32 and point.errors == 0,
               f"{config.name} at 6 dB: {point.errors} errors in {point.frames} frames")
    sigma_ratio = dmg_channel.sigma(2.0, sent_rate(code, spec_masks[4])) / dmg_channel.sigma(2.0, sent_rate(code, spec_masks[0]))
    expect(np.isclose(sigma_ratio ** 2, sent_rate(code, spec_masks[0]) / sent_rate(code, spec_masks[4])),
           f"noise follows the sent rate: {sigma_ratio}")

    # Frame-error rule on hard decisions of the channel alone, which cross 1e-4
    # near 12 dB at this rate
    table, period = dmg_code.load_shipped(8)
    code = dmg_code.Code(table, period, 16, 8)

    def uncoded(llr):
        return (llr < 0).astype(np.uint8)

    def run_chunks(chunks):
        return [measure(code, uncoded, x, first, batches) for _, x, first, batches in chunks]

    for per_round in (1, MAX_CHUNKS_PER_ROUND):
        curve = {x: measure(code, uncoded, x, 0, 1) for x in (10.0, 11.0, 12.0, 13.0, 14.0)}
        results = [(None, curve)]
        settle_crossings(results, run_chunks, per_round)
        _, x0, x1 = crossing(curve)
        expect(x0 is not None, f"uncoded curve crosses 1e-4, {per_round} chunks a round")
        for x in (x0, x1):
            if x is None:
                continue
            point = curve[x]
            batches = point.frames // BATCH
            again = measure(code, uncoded, x, 0, batches)
            expect(point.settled and point.frames % BATCH == 0, f"point {x} dB settled, {per_round} chunks a round")
            expect((again.frames, again.errors, again.frame_errors) == (point.frames, point.errors, point.frame_errors),
                   f"point {x} dB holds its batches from 0 in order, {per_round} chunks a round")
            if batches > CHUNK_BATCHES + 1:
                shorter = measure(code, uncoded, x, 0, batches - CHUNK_BATCHES)
                expect(not shorter.settled, f"point {x} dB keeps no chunk after it settled, {per_round} chunks a round")

    print(f"selftest: {passes} passed, {failures} failed")
    return failures


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Decoder models, BER study and model dump check")
    parser.add_argument("--study", action="store_true", help="run the BER study")
    parser.add_argument("--report", action="store_true", help="write the study page")
    parser.add_argument("--start", type=float, default=2.5, help="first Eb/N0 of a min-sum curve, dB")
    parser.add_argument("--start-spa", type=float, default=1.75, help="first Eb/N0 of the sum-product curve, dB")
    parser.add_argument("--step", type=float, default=0.25, help="coarse Eb/N0 step, dB")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    parser.add_argument("--dump", help="posterior dump of the testbench model")
    parser.add_argument("--llr", help="channel file the model decoded")
    parser.add_argument("--table-file", default=str(dmg_code.SHIPPED_FILE))
    parser.add_argument("--only-j", type=int, choices=(J_MIN, J_MAX), help="run the study rows of this J alone")
    parser.add_argument("--only-stopping", action="store_true",
                        help="run the early-stopping rows with the references they need, and with --report write only their section")
    parser.add_argument("--only-punctured", action="store_true",
                        help="run the punctured rows alone, and with --report write only their section")
    parser.add_argument("--start-punctured", type=float, default=PUNCT_START_DB,
                        help="first Eb/N0 of every curve of a punctured row, dB")
    parser.add_argument("--j3-table", help="include of the recommended (3,6) table form to study at J = 3")
    parser.add_argument("--seed", type=int, default=SEED_BER, help="noise seed of a study run without --report")
    parser.add_argument("--max-frames", type=int, help=f"frames at which a point around a crossing stops, {MAX_EXTENDED_FRAMES} unless given")
    parser.add_argument("--save", help="keep the curves of a study run in this file")
    parser.add_argument("--load", help="write the table (and with --report the page) from curves kept by --save")
    parser.add_argument("--timing", action="store_true", help="time one frame of the windowed decoder")
    parser.add_argument("--selftest", action="store_true", help="check the models, exit 1 on failure")
    args = parser.parse_args()

    if args.dump or args.llr:
        if not (args.dump and args.llr):
            parser.error("--dump needs --llr")
        try:
            return check_model_dump(args)
        except (OSError, ValueError) as error:
            print(f"ERROR: {error}")
            return 1
    if args.selftest:
        return 1 if selftest() else 0
    if args.timing:
        table, period = dmg_code.load_shipped(STUDY_M)
        code = dmg_code.Code(table, period, STUDY_L, STUDY_M)
        llr = dmg_channel.frames_llr(STUDY_M, STUDY_L, 1, 2.0, SEED_BER)
        started = time.time()
        WindowedDecoder(code).decode(llr)
        print(f"windowed min-sum, one frame: {time.time() - started:.2f} s")
        return 0
    if args.load:
        import pickle

        results, elapsed, jobs, *options = pickle.loads(pathlib.Path(args.load).read_bytes())
        options = {**options[0], "loaded": True} if options else None
        return write_results(results, elapsed, jobs, args.report, options)
    if args.study:
        if args.report and (args.only_j or args.j3_table or args.seed != SEED_BER):
            parser.error("--report writes the whole study on the recommended table and seed, without --only-j, --j3-table or --seed")
        return run_study(args)
    parser.error("give --study, --timing or --dump with --llr")


if __name__ == "__main__":
    sys.exit(main())
