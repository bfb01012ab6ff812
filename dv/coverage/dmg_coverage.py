#!/usr/bin/env python3
# =============================================================================
# dmg_coverage.py : coverage figures of merged Verilator data
# =============================================================================

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

CODE_TYPES = ("line", "branch")
GROUP_TYPE = "covergroup"

# Verilator names the class of a covergroup declared in a class this way
GROUP_PREFIX = "__vlAnonCG_"

# Sources of the RTL that the figures list
RTL_PATTERNS = ("*.sv", "*.svh", "*.v")

# Procedural blocks, and subroutines where a module or interface holds them.
# A deferred assertion (assert final) is not a final block.
BLOCK_WORDS = re.compile(r"(?<![\w$`])(always|always_ff|always_comb|always_latch|initial|final)(?![\w$])")
DEFERRED = re.compile(r"(assert|assume|cover)\s*$")
ROUTINE_WORDS = re.compile(r"(?<![\w$`])(function|task)(?![\w$])")
UNIT_WORDS = re.compile(r"(?<![\w$`])(module|interface|macromodule)(?![\w$])")
NON_CODE = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"', re.S)


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Merged data
# -----------------------------------------------------------------------------
def read_points(path, rtl_dir):
    """Counts of the RTL line and branch points and of the covergroup bins."""
    code = defaultdict(int)
    bins = defaultdict(int)
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            body, _, count = text.rstrip("\n").rpartition("' ")
            if not body.startswith("C '") or not count.isdigit():
                raise CoverageError(f"{path}:{number}: unreadable point")
            fields = {}
            for item in body[3:].split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError(f"{path}:{number}: unreadable field {item[:40]!r}")
                fields[key] = value
            if not all(key in fields for key in "flth") or not fields["l"].isdigit():
                raise CoverageError(f"{path}:{number}: point without file, line, type or name")
            name = os.path.normpath(fields["f"])
            if fields["t"] == GROUP_TYPE:
                bins[(name, fields["h"].removeprefix(GROUP_PREFIX))] += int(count)
            elif fields["t"] in CODE_TYPES and os.path.dirname(name) == rtl_dir:
                key = (name, int(fields["l"]), int(fields.get("n", "0")), fields["t"], fields.get("o", ""))
                code[key] += int(count)
    return code, bins


# -----------------------------------------------------------------------------
# Files with logic
# -----------------------------------------------------------------------------
def logic_words(path):
    """Keywords that make a source file one with logic, from its text alone.

    A file holds logic when, outside comments and strings, it has a procedural
    block, or a function or task inside a module or interface. Functions of a
    package get no point from Verilator, so a package is not counted."""
    with open(path, encoding="utf-8") as source:
        text = NON_CODE.sub(" ", source.read())
    found = set()
    for match in BLOCK_WORDS.finditer(text):
        if match.group(1) == "final" and DEFERRED.search(text[:match.start()]):
            continue
        found.add(match.group(1))
    if UNIT_WORDS.search(text):
        found.update(match.group(1) for match in ROUTINE_WORDS.finditer(text))
    return sorted(found)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Entries FILE | POINTS | ANCHOR | REASON."""
    entries = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 4 or not all(parts) or len(parts[3].split()) < 3:
                raise CoverageError(f"{path}:{number}: not FILE | POINTS | ANCHOR | REASON")
            kinds = [kind.strip() for kind in parts[1].split(",")]
            for kind in kinds:
                if kind not in ("*", GROUP_TYPE) and kind.partition("/")[0] not in CODE_TYPES:
                    raise CoverageError(f"{path}:{number}: {kind!r} is not *, covergroup or TYPE/COMMENT")
            entries.append({"where": f"{path}:{number}", "file": parts[0], "kinds": kinds,
                            "anchor": parts[2], "reason": parts[3], "used": 0})
    return entries


def unsynthesized_lines(lines):
    """Numbers of the lines inside `ifndef SYNTHESIS, up to its `else or `endif."""
    inside = set()
    stack = []
    for number, text in enumerate(lines, 1):
        words = text.split() or [""]
        if words[0] in ("`ifdef", "`ifndef"):
            stack.append(words[0] == "`ifndef" and words[1:2] == ["SYNTHESIS"])
        elif words[0] == "`else" and stack:
            stack[-1] = False
        elif words[0] == "`endif" and stack:
            stack.pop()
        elif any(stack):
            inside.add(number)
    return inside


def exclude_code(code, entries):
    sources = {}
    excluded = set()
    for key in code:
        name, line, _, kind, comment = key
        if name not in sources:
            with open(name, encoding="utf-8") as source:
                lines = source.read().splitlines()
            sources[name] = (lines, unsynthesized_lines(lines))
        lines, sim_only = sources[name]
        text = " ".join(lines[line - 1].split()) if 0 < line <= len(lines) else ""
        for entry in entries:
            if not fnmatch.fnmatch(name, entry["file"]):
                continue
            if "*" not in entry["kinds"] and f"{kind}/{comment}" not in entry["kinds"]:
                continue
            if entry["anchor"] == "`ifndef SYNTHESIS":
                hit = line in sim_only
            else:
                hit = " ".join(entry["anchor"].split()) in text
            if hit:
                excluded.add(key)
                entry["used"] += 1
                break
    return excluded


def bin_pattern(anchor):
    """Anchor of a bin with * and ? as wildcards and brackets taken literally.

    Verilator names the bins of an array by index (cg_code.cp_code.values[9]),
    which fnmatch would read as a character class."""
    return re.sub(r"[\[\]]", lambda match: f"[{match.group(0)}]", anchor)


def exclude_bins(bins, entries):
    excluded = set()
    for key in bins:
        for entry in entries:
            if (GROUP_TYPE in entry["kinds"] and fnmatch.fnmatch(key[0], entry["file"])
                    and fnmatch.fnmatchcase(key[1], bin_pattern(entry["anchor"]))):
                excluded.add(key)
                entry["used"] += 1
                break
    return excluded


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def figure(hit, total):
    return f"{hit:>4}/{total:<4} {'-':>6}" if not total else f"{hit:>4}/{total:<4} {100.0 * hit / total:5.1f}%"


def sums(counts, excluded, row_of, width):
    """Per row [hit, total] for each column, and the number excluded."""
    rows = defaultdict(lambda: [0] * (2 * width + 1))
    for key, count in counts.items():
        row, column = row_of(key)
        if key in excluded:
            rows[row][-1] += 1
        else:
            rows[row][2 * column] += count > 0
            rows[row][2 * column + 1] += 1
    return rows


def main():
    parser = argparse.ArgumentParser(description="Coverage figures of merged Verilator data")
    parser.add_argument("merged", help="merged coverage data of verilator_coverage --write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--groups", required=True, help="covergroups that must be present, comma separated")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch figure in percent")
    args = parser.parse_args()

    try:
        entries = read_exclusions(args.exclusions)
        code, bins = read_points(args.merged, os.path.normpath(args.rtl_dir))
        excluded = exclude_code(code, entries) | exclude_bins(bins, entries)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"problem: {error}")
        return 1
    problems = []

    # Line and branch points of the RTL
    files = sums(code, excluded, lambda key: (key[0], CODE_TYPES.index(key[3])), 2)
    measured = {key[0] for key in code}
    unmeasured = []
    for pattern in RTL_PATTERNS:
        for name in glob.glob(os.path.join(args.rtl_dir, pattern)):
            name = os.path.normpath(name)
            files[name]
            try:
                words = logic_words(name)
            except (OSError, UnicodeDecodeError) as error:
                problems.append(f"cannot read {name}: {error}")
                continue
            if words and name not in measured:
                unmeasured.append(name)
                problems.append(f"{name} holds logic ({', '.join(words)}) but has no point in the data")
    print(f"{'file':<30} {'line':>17} {'branch':>17} {'excluded':>9}")
    total = [sum(column) for column in zip(*files.values())] or [0] * 5
    for name, row in sorted(files.items()) + [("total", total)]:
        mark = "  no point, holds logic" if name in unmeasured else ""
        print(f"{name:<30} {figure(*row[0:2]):>17} {figure(*row[2:4]):>17} {row[4]:>9}{mark}")
    bare = [sum(column) for column in zip(*sums(code, set(), lambda key: (0, CODE_TYPES.index(key[3])), 2).values())]
    if bare:
        print(f"{'total without exclusions':<30} {figure(*bare[0:2]):>17} {figure(*bare[2:4]):>17}")
    for kind, (hit, count) in zip(CODE_TYPES, (total[0:2], total[2:4])):
        if not count:
            problems.append(f"no {kind} point of {args.rtl_dir}/ was measured")
        elif 100.0 * hit < args.min * count:
            problems.append(f"{kind} coverage {100.0 * hit / count:.1f}% is below {args.min:g}%")

    # Covergroup bins
    groups = sums(bins, excluded, lambda key: (key[1].split(".")[0], 0), 1)
    print(f"\n{'covergroup':<30} {'bins':>17} {'excluded':>9}")
    bin_total = [sum(column) for column in zip(*groups.values())] or [0] * 3
    for name, row in sorted(groups.items()) + [("total", bin_total)]:
        print(f"{name:<30} {figure(*row[0:2]):>17} {row[2]:>9}")
    for name in args.groups.split(","):
        if name not in groups:
            problems.append(f"covergroup {name} has no bin in the data")

    # Points and bins missed
    print("\nmissed")
    missed = [f"  {key[0]}:{key[1]} {key[3]}/{key[4]}" for key, count in sorted(code.items())
              if not count and key not in excluded]
    missed += [f"  bin {key[1]}" for key, count in sorted(bins.items()) if not count and key not in excluded]
    print("\n".join(missed) or "  none")
    if bin_total[0] < bin_total[1]:
        problems.append(f"{bin_total[1] - bin_total[0]} covergroup bins were never hit")

    print("\nexclusions")
    for entry in entries:
        print(f"  {entry['used']:>4} {entry['file']} {','.join(entry['kinds'])} {entry['anchor']}: {entry['reason']}")
        if not entry["used"]:
            problems.append(f"exclusion {entry['where']} matches no point")

    print("")
    for problem in problems:
        print(f"problem: {problem}")
    print(f"figures: line {figure(*total[0:2]).split()[-1]}, branch {figure(*total[2:4]).split()[-1]}, "
          f"bins {bin_total[0]}/{bin_total[1]} (least {args.min:g}% of lines and branches, every bin)")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
