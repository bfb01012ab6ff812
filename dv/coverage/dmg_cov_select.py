#!/usr/bin/env python3
# =============================================================================
# dmg_cov_select.py : smallest cost set of coverage runs
# =============================================================================

import argparse
import os
import re
import sys
from collections import defaultdict

from dmg_coverage import CoverageError, exclude_bins, exclude_code, read_exclusions, read_points

# Result lines of the coverage report
REPORT_SET = re.compile(r"^set (\w+)$")
REPORT_BUILD = re.compile(r"^build (\S+): (.*)$")
REPORT_RUN = re.compile(r"^run (\S+): (.*)$")
BUILT_IN = re.compile(r"^PASS built in \d+ s, cpu (\d+) s")
RUN_CPU = re.compile(r"^- Verilator: cpu ([0-9.]+) s")
LIST_RUN = re.compile(r"^list-(\d+)-")
UNIT_RUN = re.compile(r"^unit-(\S+)$")

# Words of a list line that choose a testbench other than the top one
BUILD_WORDS = ("codec", "loopback")


# -----------------------------------------------------------------------------
# Runs of the full set
# -----------------------------------------------------------------------------
def list_words(path):
    """Words of every line of the tests list, without comments, by number."""
    with open(path, encoding="utf-8") as text:
        return {number: line.partition("#")[0].split() for number, line in enumerate(text, 1)}


def read_report(path):
    """Set name, build results and run results of a coverage report."""
    set_name, builds, runs = None, {}, {}
    with open(path, encoding="utf-8") as text:
        for line in text:
            line = line.rstrip("\n")
            if match := REPORT_SET.match(line):
                set_name = match.group(1)
            elif match := REPORT_BUILD.match(line):
                builds[match.group(1)] = match.group(2)
            elif match := REPORT_RUN.match(line):
                runs[match.group(1)] = match.group(2)
    return set_name, builds, runs


def describe_run(name, lines):
    """Selection entry and testbench of a run of the report."""
    if match := UNIT_RUN.match(name):
        return f"unit {match.group(1)}", name
    match = LIST_RUN.match(name)
    if not match or int(match.group(1)) not in lines:
        raise CoverageError(f"run {name} names no line of the tests list")
    words = lines[int(match.group(1))]
    if len(words) < 3 or name != f"list-{match.group(1)}-{words[0]}-s{words[1]}-m{words[2]}":
        raise CoverageError(f"run {name} does not match its line of the tests list, which has changed since")
    build = next((word for word in words[3:] if word in BUILD_WORDS), "top")
    return "list " + " ".join(words), build


def read_seconds(path):
    """Processor seconds of a run, from the closing line of its log."""
    seconds = None
    try:
        with open(path, encoding="utf-8", errors="replace") as text:
            for line in text:
                if match := RUN_CPU.match(line):
                    seconds = float(match.group(1))
    except OSError:
        raise CoverageError(f"{path} is missing, so the run has no measured time") from None
    if seconds is None:
        raise CoverageError(f"{path} gives no processor time of the run")
    return max(1, round(seconds))


def collect(report, run_dir, tests_list):
    """Runs of a full coverage report with their entry, testbench, time and data."""
    set_name, builds, results = read_report(report)
    if set_name != "full":
        raise CoverageError(f"{report} is not a report of make coverage-full")
    if not results:
        raise CoverageError(f"{report} lists no run")
    build_seconds = {}
    for build, result in builds.items():
        match = BUILT_IN.match(result)
        if not match:
            raise CoverageError(f"build {build} did not pass or gives no processor time: {result}")
        build_seconds[build] = int(match.group(1))
    lines = list_words(tests_list)
    runs = []
    for name, result in results.items():
        data = os.path.join(run_dir, f"{name}.dat")
        if not (result.startswith("PASS") or (result.startswith("KNOWN") and os.path.isfile(data))):
            raise CoverageError(f"run {name} did not pass: {result}")
        entry, build = describe_run(name, lines)
        if build not in build_seconds:
            raise CoverageError(f"run {name} needs build {build}, which the report does not list")
        runs.append({"name": name, "entry": entry, "build": build, "data": data,
                     "seconds": read_seconds(os.path.join(run_dir, f"{name}.log"))})
    return runs, build_seconds


# -----------------------------------------------------------------------------
# Points of each run
# -----------------------------------------------------------------------------
def point_sets(runs, exclusions, rtl_dir):
    """Elements that each run supplies, as the report counts them.

    A run supplies every counted point and bin that it hit, and the presence
    of every point and bin in its data, hit or not, excluded or not. Covering
    the presence keeps the totals, the groups present, the files measured and
    the use of every exclusion of the full set."""
    entries = read_exclusions(exclusions)
    data = {}
    for run in runs:
        data[run["name"]] = read_points(run["data"], os.path.normpath(rtl_dir))
    all_code = {key for code, _ in data.values() for key in code}
    all_bins = {key for _, bins in data.values() for key in bins}
    excluded = exclude_code(dict.fromkeys(all_code, 0), entries) | exclude_bins(dict.fromkeys(all_bins, 0), entries)
    elements = {}
    for name, (code, bins) in data.items():
        found = {("seen", "code", key) for key in code} | {("seen", "bin", key) for key in bins}
        found |= {("hit", "code", key) for key, count in code.items() if count and key not in excluded}
        found |= {("hit", "bin", key) for key, count in bins.items() if count and key not in excluded}
        elements[name] = frozenset(found)
    return elements, excluded, all_code, all_bins


def figures(elements, all_code, all_bins, excluded):
    """Line, branch and bin figures of a union of elements, as hit/total."""
    hit = {element[2] for element in elements if element[0] == "hit"}
    seen = {element[2] for element in elements if element[0] == "seen"}
    result = {}
    for kind in ("line", "branch"):
        keys = {key for key in all_code if key[3] == kind and key in seen and key not in excluded}
        result[kind] = (len(keys & hit), len(keys))
    keys = {key for key in all_bins if key in seen and key not in excluded}
    result["bins"] = (len(keys & hit), len(keys))
    return result


# -----------------------------------------------------------------------------
# Greedy cover
# -----------------------------------------------------------------------------
def select(elements, cost, build_of, build_cost):
    """Runs that together supply every element of all runs, at low cost.

    Each step takes the run with the most new elements per second, where a
    run whose testbench is not yet built is charged that build as well. A
    second pass drops every run, the dearest first, whose elements the
    others still supply. Ties go to the cheaper run, then to the name."""
    goal = frozenset().union(*elements.values())
    chosen, covered, builds = [], set(), set()

    def charge(name):
        return cost[name] + (0 if build_of[name] in builds else build_cost[build_of[name]])

    while covered != goal:
        best, best_key = None, None
        for name in sorted(elements):
            if name in chosen:
                continue
            new = len(elements[name] - covered)
            if not new:
                continue
            key = (new / max(charge(name), 1), -charge(name), name)
            if best_key is None or key[:2] > best_key[:2]:
                best, best_key = name, key
        chosen.append(best)
        covered |= elements[best]
        builds.add(build_of[best])

    for name in sorted(chosen, key=lambda name: (-cost[name], name)):
        rest = [other for other in chosen if other != name]
        if rest and frozenset().union(*(elements[other] for other in rest)) == goal:
            chosen = rest
    return chosen


def sole_elements(elements, kind=None):
    """Per run, the elements of a kind (hit or seen) that no other run supplies."""
    owners = defaultdict(list)
    for name, found in elements.items():
        for element in found:
            if kind and element[0] != kind:
                continue
            owners[element].append(name)
    sole = defaultdict(int)
    for element, names in owners.items():
        if len(names) == 1:
            sole[names[0]] += 1
    return sole


# -----------------------------------------------------------------------------
# Selection file
# -----------------------------------------------------------------------------
def write_selection(path, runs, chosen, elements, build_seconds, full, picked):
    by_name = {run["name"]: run for run in runs}
    sole = sole_elements(elements, "hit")
    builds = sorted({by_name[name]["build"] for name in chosen})
    run_seconds = sum(by_name[name]["seconds"] for name in chosen)
    all_seconds = sum(run["seconds"] for run in runs)
    build_total = sum(build_seconds[build] for build in builds)

    def text_of(result):
        return ", ".join(f"{kind} {hit}/{total}" for kind, (hit, total) in result.items())

    lines = [
        "# " + "=" * 77,
        f"# {os.path.basename(path)} : runs of make coverage, generated by make coverage-select",
        "# " + "=" * 77,
        "",
        "# Written by dv/coverage/dmg_cov_select.py from the data of every run of",
        "# make coverage-full, and remade with make coverage-select. Not to be",
        "# edited by hand. An entry is the words of a line of dv/tests.list after",
        "# list, or a unit testbench after unit, and one that no longer matches",
        "# fails make coverage.",
        "",
        f"# Full set      {len(runs)} runs, {text_of(full)}",
        f"# Selected set  {len(chosen)} runs, {text_of(picked)}",
        f"# Runs          {run_seconds} s of {all_seconds} s of processor time",
        f"# Builds        {', '.join(builds)}, {build_total} s of {sum(build_seconds.values())} s of processor time",
        "",
        "# Above each entry are its testbench, its processor time, the points and bins",
        "# that it hit first in the order below, and those that no other run hits.",
    ]
    covered = set()
    for name in chosen:
        run = by_name[name]
        new = sum(1 for element in elements[name] - covered if element[0] == "hit")
        covered |= elements[name]
        lines += ["", f"# {run['build']}, {run['seconds']} s, {new} new, {sole.get(name, 0)} of no other run",
                  run["entry"]]
    with open(path, "w", encoding="utf-8") as text:
        text.write("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def selftest():
    checks = []

    def check(name, condition):
        checks.append(condition)
        print(f"{'PASS' if condition else 'FAIL'} {name}")

    # One run supplies everything but is dear, two cheap runs split it
    elements = {"a": frozenset({1, 2, 3, 4}), "b": frozenset({1, 2}), "c": frozenset({3, 4})}
    build_of = dict.fromkeys(elements, "top")
    chosen = select(elements, {"a": 100, "b": 10, "c": 10}, build_of, {"top": 5})
    check("two cheap runs before one dear run", sorted(chosen) == ["b", "c"])
    chosen = select(elements, {"a": 15, "b": 10, "c": 10}, build_of, {"top": 5})
    check("one run before two dearer ones", chosen == ["a"])

    # A run that adds nothing is never taken
    elements = {"a": frozenset({1}), "b": frozenset({1}), "c": frozenset({2})}
    chosen = select(elements, {"a": 5, "b": 1, "c": 1}, dict.fromkeys(elements, "top"), {"top": 1})
    check("redundant runs left out", sorted(chosen) == ["b", "c"])

    # A dear build is avoided when a built testbench supplies the same
    elements = {"unit": frozenset({1, 2}), "top1": frozenset({1}), "top2": frozenset({2, 3})}
    build_of = {"unit": "unit", "top1": "top", "top2": "top"}
    chosen = select(elements, {"unit": 1, "top1": 5, "top2": 5}, build_of, {"unit": 100, "top": 10})
    check("unit build avoided", sorted(chosen) == ["top1", "top2"])
    chosen = select(elements, {"unit": 1, "top1": 5, "top2": 5}, build_of, {"unit": 1, "top": 10})
    check("cheap unit build used", sorted(chosen) == ["top2", "unit"])

    # An element that one run alone supplies keeps that run
    elements = {"a": frozenset(range(10)), "b": frozenset({10})}
    chosen = select(elements, {"a": 1, "b": 1000}, {"a": "top", "b": "lb"}, {"top": 1, "lb": 1000})
    check("sole supplier kept", sorted(chosen) == ["a", "b"])
    check("sole counts", sole_elements(elements) == {"a": 10, "b": 1})

    # Every selection covers the union of all runs
    elements = {f"r{k}": frozenset({k % 7, k % 5 + 10, k % 3 + 20}) for k in range(30)}
    chosen = select(elements, {name: 1 + int(name[1:]) for name in elements},
                    dict.fromkeys(elements, "top"), {"top": 1})
    union = frozenset().union(*elements.values())
    check("union reached", frozenset().union(*(elements[name] for name in chosen)) == union)

    # Names of report runs
    lines = {3: ["t1_smoke", "1", "32"], 7: ["lb_pauses", "44", "32", "loopback", "+FAR=A"],
             9: ["t1_smoke", "31", "32", "codec"]}
    check("plain run", describe_run("list-3-t1_smoke-s1-m32", lines) == ("list t1_smoke 1 32", "top"))
    check("loopback run", describe_run("list-7-lb_pauses-s44-m32", lines)
          == ("list lb_pauses 44 32 loopback +FAR=A", "loopback"))
    check("codec run", describe_run("list-9-t1_smoke-s31-m32", lines) == ("list t1_smoke 31 32 codec", "codec"))
    check("unit run", describe_run("unit-control", lines) == ("unit control", "unit-control"))
    for name, run in (("missing line refused", "list-4-t1_smoke-s1-m32"),
                      ("changed line refused", "list-3-t1_smoke-s2-m32")):
        try:
            describe_run(run, lines)
            check(name, False)
        except CoverageError:
            check(name, True)

    failed = checks.count(False)
    print(f"selftest: {len(checks) - failed} passed, {failed} failed")
    return failed == 0


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Smallest cost set of coverage runs with the hits of all runs")
    parser.add_argument("--selftest", action="store_true", help="check the selection, exit 1 on failure")
    parser.add_argument("--report", help="report of make coverage-full")
    parser.add_argument("--runs", help="folder of the runs' data and logs")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--out", help="selection file to write")
    args = parser.parse_args()
    if args.selftest:
        return 0 if selftest() else 1
    if not (args.report and args.runs and args.out):
        parser.error("--report, --runs and --out are needed")

    try:
        runs, build_seconds = collect(args.report, args.runs, args.tests)
        elements, excluded, all_code, all_bins = point_sets(runs, args.exclusions, args.rtl_dir)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"problem: {error}")
        return 1
    cost = {run["name"]: run["seconds"] for run in runs}
    build_of = {run["name"]: run["build"] for run in runs}
    chosen = select(elements, cost, build_of, build_seconds)

    # The two sets must reach the same elements, and so the same figures
    goal = frozenset().union(*elements.values())
    reached = frozenset().union(*(elements[name] for name in chosen))
    full = figures(goal, all_code, all_bins, excluded)
    picked = figures(reached, all_code, all_bins, excluded)
    for kind in full:
        print(f"{kind:<7} full {full[kind][0]}/{full[kind][1]}, selected {picked[kind][0]}/{picked[kind][1]}")
    if reached != goal or full != picked:
        print("problem: the selected runs miss elements of the full set")
        return 1
    write_selection(args.out, runs, chosen, elements, build_seconds, full, picked)
    print(f"{len(chosen)} of {len(runs)} runs selected, written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
