#!/usr/bin/env python3
# =============================================================================
# dmg_code.py : code construction, reference encoder and H check
# =============================================================================
"""Code construction, reference encoder and H check of coded-frame dumps.

A coded-frame dump holds header lines that start with // and then one bit
(0 or 1) a line. The bits are the full codeword, frame by frame, position
t = 0 to L-1, and bit b = 0 to 2Z-1 of the position (information bits 0 to
Z-1, then parity bits). Punctured parity beats are included, with the
values that the encoder computed, so a frame is checked against H whatever
the masks. The header lines read "// KEY = VALUE":

  M       circulant size of the build (required)
  L       positions of a frame (required)
  frames  frames in the file (required)
  Z       circulant size of the frames, M when absent
  J       3 or 4, 4 when absent
  T, S    period and the T*4*2 table entries in phase, offset, column order,
          the shipped table when absent
  PM      the four puncturing masks PM[0] to PM[3] as hexadecimal bytes
          (0x prefix optional), all 0 when absent

A dump whose masks puncture every parity beat of a phase (status PUNCT_ALL)
is refused. Other header lines are ignored.
"""

import argparse
import pathlib
import re
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Code constants
# -----------------------------------------------------------------------------
T_MAX = 4
PHASES = 4
PARITY_BEATS = 8
DL = 4
COLS = 2
EDGES = DL * COLS
J_MIN = 3
J_MAX = DL

REPO = pathlib.Path(__file__).resolve().parents[2]
SHIPPED_FILE = REPO / "rtl" / "dmg_shipped_table.svh"
RECOMMENDED_FILE = REPO / "dv" / "tests" / "cases" / "dmg_recommended_j3.svh"

SEED_SELFTEST = 20_101


# -----------------------------------------------------------------------------
# Protograph
# -----------------------------------------------------------------------------
def tails(j):
    """Tail positions of a frame of the (j, 2j) protograph."""
    return j - 1


def check_j(j):
    if j not in range(J_MIN, J_MAX + 1):
        raise ValueError(f"J = {j} is neither 3 nor 4")
    return j


# -----------------------------------------------------------------------------
# Shift tables
# -----------------------------------------------------------------------------
def normalize_table(table, period):
    """Return the table as an int64 array of shape (period, DL, COLS)."""
    table = np.asarray(table, dtype=np.int64)
    if table.ndim != 3 or table.shape[1:] != (DL, COLS) or table.shape[0] < period:
        raise ValueError(f"table shape {table.shape} does not hold T = {period}")
    return table[:period].copy()


def load_table(path, period_name, table_name):
    """Parse one table literal and its T from a table include."""
    text = pathlib.Path(path).read_text()
    period = re.search(rf"\b{period_name}\s*=\s*(\d+)\s*;", text)
    body = re.search(rf"\b{table_name}\s*=\s*(.*?);", text, re.S)
    if period is None or body is None:
        raise ValueError(f"{path}: no {period_name} or {table_name}")
    values = [int(v) for v in re.findall(r"SHIFT_W'\(\s*(\d+)\s*\)", body.group(1))]
    if len(values) != T_MAX * DL * COLS:
        raise ValueError(f"{path}: {table_name} holds {len(values)} entries")

    # Literal order is phase, offset and column from the highest index down
    full = np.array(values, dtype=np.int64).reshape(T_MAX, DL, COLS)[::-1, ::-1, ::-1]
    return normalize_table(full, int(period.group(1))), int(period.group(1))


def load_shipped(m, path=SHIPPED_FILE):
    """TABLE_M<m> and SHIPPED_T of the shipped table include."""
    return load_table(path, "SHIPPED_T", f"TABLE_M{m}")


def load_recommended(m, path=RECOMMENDED_FILE):
    """RECOMMENDED_J3_M<m> and RECOMMENDED_J3_T of the recommended (3,6) table include."""
    return load_table(path, "RECOMMENDED_J3_T", f"RECOMMENDED_J3_M{m}")


def table_literal(table):
    """Nested packed-array literal of a (T_MAX, DL, COLS) table, highest index first."""
    phases = []
    for e in reversed(range(T_MAX)):
        rows = []
        for j in reversed(range(DL)):
            pair = ", ".join(f"SHIFT_W'({int(table[e][j][c])})" for c in reversed(range(COLS)))
            rows.append(f"        '{{{pair}}}")
        phases.append("    '{\n" + ",\n".join(rows) + "\n    }")
    return "'{\n" + ",\n".join(phases) + "\n}"


def padded(table):
    full = np.zeros((T_MAX, DL, COLS), dtype=np.int64)
    full[: table.shape[0]] = table
    return full


# -----------------------------------------------------------------------------
# Parity-check structure
# -----------------------------------------------------------------------------
class Code:
    """H of one frame as index arrays.

    m is the circulant size of the frame, Z of the specification, which is
    M or a quarter multiple of it. Bit index of bit b of position t is
    t * 2m + b, check index of check r of row block t is t * m + r. check_bits[n, 2 * j + c] is the bit that check n
    joins through offset j and column c, or -1 when the edge is absent. Edges
    with j >= J are absent, so every code keeps EDGES slots per check.
    """

    def __init__(self, table, period, length, m, j=J_MAX):
        self.table = normalize_table(table, period)
        self.period = period
        self.length = length
        self.m = m
        self.j = check_j(j)
        self.tails = tails(j)
        self.n_bits = length * COLS * m
        self.n_checks = length * m

        lane = np.arange(m)
        check_bits = np.full((length, m, EDGES), -1, dtype=np.int64)
        for t in range(length):
            for j in range(self.j):
                if t - j < 0:
                    continue
                for c in range(COLS):
                    shift = self.table[(t - j) % period][j][c]
                    check_bits[t, :, 2 * j + c] = (t - j) * COLS * m + c * m + (lane + shift) % m
        self.check_bits = check_bits.reshape(self.n_checks, EDGES)

        # Tail information bits are known zeros
        pinned = np.zeros((length, COLS, m), dtype=bool)
        pinned[length - self.tails :, 0, :] = True
        self.pinned = pinned.reshape(-1)
        info = np.zeros((length, COLS, m), dtype=bool)
        info[: length - self.tails, 0, :] = True
        self.info = info.reshape(-1)

    @property
    def rate(self):
        return (self.length - self.tails) / (2 * self.length)

    def h_gf2(self, limit=4096):
        """Dense galois.GF2 H, for small frames only."""
        import galois

        if self.n_checks > limit:
            raise ValueError(f"dense H refused above {limit} checks")
        dense = np.zeros((self.n_checks, self.n_bits), dtype=np.uint8)
        rows, slots = np.nonzero(self.check_bits >= 0)
        dense[rows, self.check_bits[rows, slots]] = 1
        return galois.GF2(dense)

    def syndrome_index(self, words):
        """Syndrome of words shaped (..., n_bits) from the index arrays."""
        words = np.asarray(words, dtype=np.uint8)
        gathered = np.where(self.check_bits >= 0, words[..., self.check_bits], 0)
        return np.bitwise_xor.reduce(gathered, axis=-1)


# -----------------------------------------------------------------------------
# Reference encoder
# -----------------------------------------------------------------------------
def encode(table, period, length, m, info, j=J_MAX):
    """Encode information shaped (frames, L-J+1, M) into (frames, L, 2, M)."""
    table = normalize_table(table, period)
    info = np.asarray(info, dtype=np.uint8)
    frames = info.shape[0]
    last = length - tails(check_j(j))
    if info.shape[1:] != (last, m):
        raise ValueError(f"information shape {info.shape[1:]} is not ({last}, {m})")
    word = np.zeros((frames, length, COLS, m), dtype=np.uint8)
    word[:, :last, 0, :] = info

    # Sigma over the 2J-1 other present contributions
    offsets = j
    for t in range(length):
        sigma = np.zeros((frames, m), dtype=np.uint8)
        for j in range(offsets):
            if t - j < 0:
                continue
            for c in range(COLS):
                if j == 0 and c == 1:
                    continue
                shift = table[(t - j) % period][j][c]
                sigma ^= np.roll(word[:, t - j, c, :], -shift, axis=-1)
        word[:, t, 1, :] = np.roll(sigma, table[t % period][0][1], axis=-1)
    return word


# -----------------------------------------------------------------------------
# H check with galois
# -----------------------------------------------------------------------------
def circulant_gf2(shift, m):
    import galois

    return galois.GF2(np.roll(np.eye(m, dtype=np.uint8), shift, axis=1))


def syndrome_gf2(table, period, word, j=J_MAX):
    """Row-block syndromes of one word shaped (L, 2, M), as circulant products over GF(2)."""
    import galois

    table = normalize_table(table, period)
    length, _, m = word.shape
    offsets = check_j(j)
    circulants = {}
    columns = galois.GF2(np.asarray(word, dtype=np.uint8))
    syndrome = galois.GF2.Zeros((length, m))
    for t in range(length):
        for j in range(offsets):
            if t - j < 0:
                continue
            for c in range(COLS):
                shift = int(table[(t - j) % period][j][c])
                if shift not in circulants:
                    circulants[shift] = circulant_gf2(shift, m)
                syndrome[t] += circulants[shift] @ columns[t - j, c]
    return np.asarray(syndrome, dtype=np.uint8)


# -----------------------------------------------------------------------------
# Dump files
# -----------------------------------------------------------------------------
HEADER = re.compile(r"^//\s*([A-Za-z][\w/]*)\s*[:=]?\s*(.*?)\s*$")


def read_dump(path, value):
    """Read a // header and one value per line; value() parses a line or raises."""
    header = {}
    values = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        if line.startswith("//"):
            match = HEADER.match(line)
            if match:
                header.setdefault(match.group(1), match.group(2))
            continue
        try:
            values.append(value(line))
        except ValueError as error:
            raise ValueError(f"{path}:{number}: unparsed line {raw!r}") from error
    return header, values


def header_int(header, key, path):
    if key not in header:
        raise ValueError(f"{path}: header has no {key}")
    return int(header[key].split()[0])


def header_j(header, path):
    """J of a dump, 4 when the header has no J line."""
    j = header_int(header, "J", path) if "J" in header else J_MAX
    if j not in range(J_MIN, J_MAX + 1):
        raise ValueError(f"{path}: J = {j} is neither 3 nor 4")
    return j


def check_z(z, m):
    """Z = Q * M / 4 with Q = 1 to 4."""
    if m % 4 or z not in [q * m // 4 for q in range(1, 5)]:
        raise ValueError(f"Z = {z} is not Q * M / 4 with Q = 1 to 4 at M = {m}")
    return z


def header_z(header, m, path):
    """Circulant size of a dump, M when the header has no Z line."""
    z = header_int(header, "Z", path) if "Z" in header else m
    try:
        return check_z(z, m)
    except ValueError as error:
        raise ValueError(f"{path}: {error}") from error


def header_table(header, m, path, table_file, z=None, j=J_MAX):
    """Shift table and T of a dump, from its S line or the shipped include.

    Entries in use (j below J) must be below Z; the dump's own S line may hold
    larger values in unused entries, as the register file allows.
    """
    z = m if z is None else z
    if "S" in header:
        period = header_int(header, "T", path)
        entries = [int(v) for v in header["S"].split()]
        if len(entries) != period * DL * COLS or any(not 0 <= v < m for v in entries):
            raise ValueError(f"{path}: S holds {len(entries)} entries, T = {period} needs {period * DL * COLS}")
        table = np.array(entries, dtype=np.int64).reshape(period, DL, COLS)
    else:
        table, period = load_shipped(m, table_file)
        if "T" in header and header_int(header, "T", path) != period:
            raise ValueError(f"{path}: T given without S differs from the shipped T")
    if (table[:, :j, :] >= z).any():
        raise ValueError(f"{path}: an entry in use is not below Z = {z}")
    return table, period


def header_masks(header, path):
    """PM[0] to PM[3] of a dump, all 0 when the header has no PM line."""
    if "PM" not in header:
        return (0,) * PHASES
    try:
        masks = tuple(int(v, 16) for v in header["PM"].split())
    except ValueError:
        masks = ()
    if len(masks) != PHASES or any(not 0 <= v < 1 << PARITY_BEATS for v in masks):
        raise ValueError(f"{path}: PM {header['PM']!r} is not four bytes")
    return masks


# -----------------------------------------------------------------------------
# Puncturing
# -----------------------------------------------------------------------------
def quarters(z, m):
    """Q = 4Z/M, the parity beats of a position are 2Q."""
    return 4 * check_z(z, m) // m


def sent_parity(mask, q):
    """Parity beats n < 2Q that a mask leaves sent, in increasing order."""
    return [n for n in range(2 * q) if not (mask >> n) & 1]


def check_masks(masks, q):
    """Raise when a mask punctures every parity beat of its phase (PUNCT_ALL)."""
    for phase, mask in enumerate(masks):
        if not sent_parity(mask, q):
            raise ValueError(f"PM[{phase}] = 0x{mask:02X} punctures all {2 * q} parity beats at Q = {q}")


def n_max(masks, q):
    return max(len(sent_parity(mask, q)) for mask in masks)


def smallest_p(masks, q, p_min=8):
    """Smallest P of the beat rule, P >= 3Q and P >= 2Q + n_max, and of P_MIN."""
    return max(p_min, 3 * q, 2 * q + n_max(masks, q))


def family(member, q):
    """Masks of member m of the nested family: the first m*Q pairs of rounds
    r = 0 to Q-1 over phases 0, 2, 1, 3, where phases 0 and 2 take parity
    beat 2r+1 and phases 1 and 3 take parity beat 2r."""
    pairs = [(phase, 2 * r + 1 if phase % 2 == 0 else 2 * r) for r in range(q) for phase in (0, 2, 1, 3)]
    masks = [0] * PHASES
    for phase, beat in pairs[: member * q]:
        masks[phase] |= 1 << beat
    return tuple(masks)


def punctured_bits(masks, length, z, m):
    """Boolean array (L, 2Z), True on the bits of punctured parity beats."""
    q = quarters(z, m)
    lanes = m // 8
    punctured = np.zeros((length, COLS * z), dtype=bool)
    for t in range(length):
        for n in range(2 * q):
            if n not in sent_parity(masks[t % PHASES], q):
                punctured[t, z + n * lanes : z + (n + 1) * lanes] = True
    return punctured


def line_beats(masks, q, position, tail):
    """(cycle, beat) of every beat that a position sends on the line, coded
    or soft stream; beats 0 to 2Q-1 are information, 2Q + n parity beat n."""
    beats = [] if tail else [(n, n) for n in range(2 * q)]
    beats += [(2 * q + i, 2 * q + n) for i, n in enumerate(sent_parity(masks[position % PHASES], q))]
    return beats


def parse_bit(line):
    if line not in ("0", "1"):
        raise ValueError(line)
    return int(line)


def check_encoder_dump(path, table_file):
    """Check every frame of an encoder dump; return the number of failed frames."""
    header, bits = read_dump(path, parse_bit)
    m = header_int(header, "M", path)
    z = header_z(header, m, path)
    length = header_int(header, "L", path)
    frames = header_int(header, "frames", path)
    j = header_j(header, path)
    table, period = header_table(header, m, path, table_file, z, j)
    masks = header_masks(header, path)
    try:
        check_masks(masks, quarters(z, m))
    except ValueError as error:
        raise ValueError(f"{path}: {error}") from error
    last = length - tails(j)

    # A position holds 2Z bits, information bits first, punctured beats included
    expected = frames * length * COLS * z
    if len(bits) != expected:
        raise ValueError(f"{path}: {len(bits)} bits, header promises {expected}")
    words = np.array(bits, dtype=np.uint8).reshape(frames, length, COLS, z)

    failed = 0
    reference = encode(table, period, length, z, words[:, :last, 0, :], j)
    for f in range(frames):
        problems = []
        unsatisfied = int(syndrome_gf2(table, period, words[f], j).sum())
        if unsatisfied:
            problems.append(f"{unsatisfied} unsatisfied checks")
        tail = int(words[f, last:, 0, :].sum())
        if tail:
            problems.append(f"{tail} tail information bits set")
        wrong = np.argwhere(words[f] != reference[f])
        if len(wrong):
            t, c, b = wrong[0]
            problems.append(f"{len(wrong)} bits differ from the reference encoder, first at position {t} bit {c * z + b}")
        if problems:
            failed += 1
            print(f"frame {f}: FAIL, " + ", ".join(problems))
    punctured = int(punctured_bits(masks, length, z, m).sum()) // (m // 8)
    pm = " ".join(f"0x{v:02X}" for v in masks)
    print(f"{path}: M = {m}, Z = {z}, L = {length}, T = {period}, J = {j}, PM = {pm} ({punctured} parity beats a frame "
          f"punctured, checked in full), {frames} frames, {frames - failed} passed, {failed} failed")
    return failed


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def selftest():
    import tempfile

    import galois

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

    # Codewords of both protographs
    for j in (J_MAX, J_MIN):
        for period, length, m in ((1, 16, 8), (3, 16, 8), (4, 20, 8), (2, 17, 16)):
            table = rng.integers(0, m, size=(period, DL, COLS))
            code = Code(table, period, length, m, j)
            h = code.h_gf2()
            name = f"J = {j}, T = {period}"

            # Full row rank, and the null space is spanned by the information bits
            expect(np.linalg.matrix_rank(h) == code.n_checks, f"rank of H, {name}")
            info = rng.integers(0, 2, size=(4, length - tails(j), m))
            words = encode(table, period, length, m, info, j)
            flat = words.reshape(4, -1)
            expect(not np.any(h @ galois.GF2(flat.T)), f"dense H c = 0, {name}")
            expect(not np.any(code.syndrome_index(flat)), f"index H c = 0, {name}")
            expect(not any(syndrome_gf2(table, period, w, j).any() for w in words), f"circulant H c = 0, {name}")
            expect(not words[:, length - tails(j) :, 0, :].any(), f"tail information zero, {name}")
            expect(np.isclose(code.rate, (length - j + 1) / (2 * length)), f"rate, {name}")

            # Row degrees 2, 4, ... up to 2J, and every bit of an interior position in J checks
            degree = (code.check_bits.reshape(length, m, EDGES) >= 0).sum(axis=2)[:, 0]
            wanted = [2 * min(t + 1, j) for t in range(length)]
            expect(degree.tolist() == wanted, f"row degrees {degree.tolist()[:5]}, {name}")
            column = np.bincount(code.check_bits[code.check_bits >= 0], minlength=code.n_bits)
            expect(np.all(column.reshape(length, -1)[: length - j + 1] == j), f"column degree J, {name}")

            # Every single-bit error outside the pinned bits shows
            flipped = flat[0].copy()
            bit = int(rng.integers(0, code.n_bits))
            flipped[bit] ^= 1
            expect(code.syndrome_index(flipped).any(), f"single error seen, {name}")
            expect(syndrome_gf2(table, period, flipped.reshape(length, COLS, m), j).any(), f"single error seen by galois, {name}")

            # A codeword of one protograph is not one of the other
            other = J_MIN if j == J_MAX else J_MAX
            foreign = Code(table, period, length, m, other)
            expect(foreign.syndrome_index(flat).any(axis=1).all(), f"codeword of J = {j} fails H of J = {other}, T = {period}")

    # Entries j = 3 are ignored by the (3,6) code, and used by the (4,8) code
    table = rng.integers(0, 32, size=(3, DL, COLS))
    changed = table.copy()
    changed[:, 3, :] = (changed[:, 3, :] + 1 + rng.integers(0, 30, size=(3, COLS))) % 32
    info = rng.integers(0, 2, size=(2, 16 - tails(3), 32))
    expect(np.array_equal(Code(table, 3, 16, 32, 3).check_bits, Code(changed, 3, 16, 32, 3).check_bits), "J = 3 H ignores j = 3")
    expect(np.array_equal(encode(table, 3, 16, 32, info, 3), encode(changed, 3, 16, 32, info, 3)), "J = 3 encoder ignores j = 3")
    expect(not np.array_equal(Code(table, 3, 16, 32).check_bits, Code(changed, 3, 16, 32).check_bits), "J = 4 H uses j = 3")
    try:
        Code(table, 3, 16, 32, 5)
        expect(False, "J = 5 refused")
    except ValueError:
        expect(True, "J = 5 refused")

    # Encoder dump check passes a true dump and fails every damaged one
    table, period = load_shipped(32)
    entries = " ".join(str(v) for v in table.reshape(-1))
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "encoder.txt"
        for j in (J_MAX, J_MIN):
            words = encode(table, period, 16, 32, rng.integers(0, 2, size=(2, 16 - tails(j), 32)), j)
            bits = [str(v) for v in words.reshape(-1)]
            first_tail = (16 - tails(j)) * 64
            last_info = (16 - tails(j) - 1) * 64
            own = f"// J = {j}\n"
            wrong = f"// J = {J_MIN + J_MAX - j}\n"
            plain = "// M = 32\n// L = 16\n// frames = 2\n"
            listed = f"// M = 32\n// L = 16\n// T = {period}\n// S = {entries}\n// frames = 2\n"
            damage = (
                ("none", plain + own, lambda b: b, True),
                ("none, table in the header", listed + own, lambda b: b, True),
                ("no J line", plain, lambda b: b, j == J_MAX),
                ("other J", plain + wrong, lambda b: b, False),
                ("J out of range", plain + "// J = 2\n", lambda b: b, False),
                ("flipped parity bit", plain + own, lambda b: b[:40] + [str(1 - int(b[40]))] + b[41:], False),
                ("first tail bit set", plain + own, lambda b: b[:first_tail] + ["1"] + b[first_tail + 1 :], False),
                ("last information bit flipped", plain + own, lambda b: b[:last_info] + [str(1 - int(b[last_info]))] + b[last_info + 1 :], False),
                ("unparsed line", plain + own, lambda b: b[:7] + ["2"] + b[8:], False),
                ("missing bit", plain + own, lambda b: b[:-1], False),
            )
            for what, header, change, good in damage:
                path.write_text(header + "\n".join(change(list(bits))) + "\n")
                try:
                    result = check_encoder_dump(path, SHIPPED_FILE) == 0
                except ValueError:
                    result = False
                expect(result == good, f"encoder dump check, J = {j}, {what}")

    # Circulant sizes below M: codewords, Z lines in the dump header, and
    # dumps whose Z, bit count or entries do not agree
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "encoder_z.txt"
        for q, j in ((1, J_MAX), (2, J_MIN), (3, J_MAX), (2, J_MAX)):
            m, z, period, length = 32, 8 * q, 1 + q % 3, 18
            table = rng.integers(0, z, size=(period, DL, COLS))
            code = Code(table, period, length, z, j)
            h = code.h_gf2()
            info = rng.integers(0, 2, size=(2, length - tails(j), z))
            words = encode(table, period, length, z, info, j)
            name = f"Z = {z}, J = {j}, T = {period}"
            expect(np.linalg.matrix_rank(h) == code.n_checks, f"rank of H, {name}")
            expect(not np.any(h @ galois.GF2(words.reshape(2, -1).T)), f"dense H c = 0, {name}")
            expect(not any(syndrome_gf2(table, period, w, j).any() for w in words), f"circulant H c = 0, {name}")

            # A codeword at Z, padded with zero lanes, is no codeword at Z = M
            if z < m:
                padded_words = np.zeros((2, length, COLS, m), dtype=np.uint8)
                padded_words[..., :z] = words
                full = Code(table, period, length, m, j)
                expect(full.syndrome_index(padded_words.reshape(2, -1)).any(axis=1).all(),
                       f"padded codeword fails H at Z = M, {name}")

            bits = [str(v) for v in words.reshape(-1)]
            entries = " ".join(str(v) for v in table.reshape(-1))
            base = f"// M = {m}\n// L = {length}\n// T = {period}\n// S = {entries}\n// J = {j}\n// frames = 2\n"
            big = table.copy()
            big[0, 0, 0] = z
            big_entries = " ".join(str(v) for v in big.reshape(-1))
            unused = table.copy()
            if j == J_MIN:
                unused[:, 3, :] = m - 1
            unused_entries = " ".join(str(v) for v in unused.reshape(-1))
            damage = (
                ("none", base + f"// Z = {z}\n", bits, True),
                ("no Z line", base, bits, z == m),
                ("Z off the quarters", base + f"// Z = {z + 1}\n", bits, False),
                ("Z above M", base + f"// Z = {m + 8}\n", bits, False),
                ("entry in use at Z", base.replace(entries, big_entries) + f"// Z = {z}\n", bits, False),
                ("unused entries at or above Z", base.replace(entries, unused_entries) + f"// Z = {z}\n", bits, True),
                ("2M bits a position", base + f"// Z = {z}\n", bits + ["0"] * (2 * length * 2 * (m - z)), z == m),
                ("flipped parity bit", base + f"// Z = {z}\n", bits[:z + 1] + [str(1 - int(bits[z + 1]))] + bits[z + 2 :], False),
            )
            for what, header, body, good in damage:
                path.write_text(header + "\n".join(body) + "\n")
                try:
                    result = check_encoder_dump(path, SHIPPED_FILE) == 0
                except ValueError:
                    result = False
                expect(result == good, f"encoder dump check, {name}, {what}")

    # Nested family and smallest P of the Codec Specification, section 13.5
    members = ((0x00, 0x00, 0x00, 0x00), (0x02, 0x01, 0x02, 0x01), (0x0A, 0x05, 0x0A, 0x05),
               (0x2A, 0x15, 0x2A, 0x15), (0xAA, 0x55, 0xAA, 0x55))
    smallest = ((8, 8, 12, 16), (8, 8, 12, 15), (8, 8, 11, 14), (8, 8, 10, 13), (8, 8, 9, 12))
    for member in range(5):
        expect(family(member, 4) == members[member], f"family member {member} at Q = 4: {family(member, 4)}")
        for q in range(1, 5):
            got = smallest_p(family(member, q), q)
            expect(got == smallest[member][q - 1], f"smallest P {got} of member {member} at Q = {q}")
            if member:
                wider = family(member - 1, q)
                expect(all(a & b == a for a, b in zip(wider, family(member, q))), f"member {member} nests {member - 1}, Q = {q}")

    # Sent beats and their cycles, bits at and above 2Q ignored
    expect(sent_parity(0xAA, 4) == [0, 2, 4, 6] and sent_parity(0x55, 4) == [1, 3, 5, 7], "sent beats of 0xAA and 0x55")
    expect(sent_parity(0xF0, 2) == [0, 1, 2, 3], "mask bits at and above 2Q ignored")
    expect(line_beats((0xFE, 0, 0, 0), 4, 4, False) == [(n, n) for n in range(8)] + [(8, 8)], "one parity beat at cycle 2Q")
    expect(line_beats((0, 0, 0, 0x55), 2, 7, True) == [(4, 5), (5, 7)], "tail position of phase 3 at Q = 2")
    for masks, q, good in (((0xFF, 0, 0, 0), 4, False), ((0, 0, 0, 0x0F), 2, False), ((0, 0, 0x7F, 0), 4, True),
                           ((0, 0, 0, 0xFC), 1, True)):
        try:
            check_masks(masks, q)
            result = True
        except ValueError:
            result = False
        expect(result == good, f"PUNCT_ALL of {masks} at Q = {q}")

    # Punctured frames: the dump carries the full codeword and its masks
    table, period = load_shipped(32)
    entries = " ".join(str(v) for v in table.reshape(-1))
    with tempfile.TemporaryDirectory() as folder:
        path = pathlib.Path(folder) / "encoder_pm.txt"
        length, m = 17, 32
        for q in (4, 3):
            z = q * m // 4
            small = table % z
            small_entries = " ".join(str(v) for v in small.reshape(-1))
            masks = family(4, q)
            words = encode(small, period, length, z, rng.integers(0, 2, size=(2, length - tails(J_MAX), z)))
            bits = [str(v) for v in words.reshape(-1)]
            punctured = punctured_bits(masks, length, z, m)
            expect(int(punctured.sum()) == length * (z // 2), f"half the parity bits punctured at Q = {q}")
            expect(not punctured[:, :z].any(), f"no information bit punctured at Q = {q}")
            sent = np.concatenate([w[~punctured.reshape(-1)] for w in words.reshape(2, -1)])
            pm = " ".join(f"0x{v:02X}" for v in masks)
            base = f"// M = {m}\n// L = {length}\n// T = {period}\n// S = {small_entries}\n// Z = {z}\n// frames = 2\n"
            flip = z + 3 * (m // 8)
            damage = (
                ("full codeword", base + f"// PM = {pm}\n", bits, True),
                ("full codeword, PM without 0x", base + f"// PM = {pm.replace('0x', '')}\n", bits, True),
                ("punctured parity bit flipped", base + f"// PM = {pm}\n", bits[:flip] + [str(1 - int(bits[flip]))] + bits[flip + 1 :], False),
                ("sent beats only", base + f"// PM = {pm}\n", [str(v) for v in sent], False),
                ("all parity of a phase", base + f"// PM = 0x00 0x{(1 << 2 * q) - 1:02X} 0x00 0x00\n", bits, False),
                ("three masks", base + "// PM = 0x00 0x01 0x02\n", bits, False),
                ("mask above a byte", base + "// PM = 0x00 0x100 0x00 0x00\n", bits, False),
            )
            for what, header, body, good in damage:
                path.write_text(header + "\n".join(body) + "\n")
                try:
                    result = check_encoder_dump(path, SHIPPED_FILE) == 0
                except ValueError:
                    result = False
                expect(result == good, f"punctured dump check, Q = {q}, {what}")
        expect(entries != "", "shipped entries read")

    # Round trip through the shipped table include
    for m in (8, 32, 256):
        table, period = load_shipped(m)
        expect(table.shape == (period, DL, COLS) and table.max() < m, f"shipped table M = {m}")

    print(f"selftest: {passes} passed, {failures} failed")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("dumps", nargs="*", help="encoder dumps written by the testbench")
    parser.add_argument("--table-file", default=str(SHIPPED_FILE), help="shipped table include")
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args()

    if args.selftest:
        return 1 if selftest() else 0
    if not args.dumps:
        parser.error("no dump given")
    failed = 0
    for path in args.dumps:
        try:
            failed += check_encoder_dump(path, args.table_file)
        except (OSError, ValueError) as error:
            print(f"ERROR: {error}")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
