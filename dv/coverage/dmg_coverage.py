#!/usr/bin/env python3
# =============================================================================
# dmg_coverage.py : Verilator line and branch coverage of rtl/
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import subprocess
import sys
import tempfile
import time
from collections import defaultdict

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# Verilator point types: "line" points are the block, if, else, elsif and case
# points, "branch" points the if/else and cond_then/cond_else pairs.
COUNTED_TYPES = ("line", "branch")

# A random start state of every variable, drawn from +verilator+seed
RANDOM_INIT_ARGS = ["+verilator+rand+reset+2"]

# Unoptimized C++ builds several times faster, and the runs are short
BUILD_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-MAKEFLAGS", "OPT_FAST=-O0",
]

CLOSING_COUNT = re.compile(r"(^|[^0-9])([0-9]+) passed, ([0-9]+) failed\s*$")


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def parse_point(line, where):
    """Fields and count of one C line of a Verilator coverage file."""
    if not line.startswith("C '"):
        raise CoverageError(f"{where}: not a coverage point: {line.strip()[:80]}")
    end = line.rfind("'")
    count = line[end + 1:].strip()
    if end <= 2 or not count.isdigit():
        raise CoverageError(f"{where}: unreadable coverage point: {line.strip()[:80]}")
    fields = {}
    for item in line[3:end].split("\x01")[1:]:
        key, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"{where}: unreadable field {item[:40]!r}")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise CoverageError(f"{where}: point without field {key}")
    if not fields["l"].isdigit():
        raise CoverageError(f"{where}: point line {fields['l']!r} is not a number")
    return fields, int(count)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            if line.startswith("#") or not line.strip():
                continue
            points.append(parse_point(line, f"{path}:{number}"))
    return points


def rtl_file(name, rtl_dir, root):
    """Path of a point's file relative to root when it lies in rtl_dir, else None."""
    path = os.path.normpath(os.path.join(root, name))
    rel = os.path.relpath(path, root)
    if os.path.dirname(rel) != os.path.normpath(rtl_dir):
        return None
    return rel


def merge_by_source(points, rtl_dir, root):
    """Counts of the counted RTL points, summed over instances and parameter sets."""
    merged = defaultdict(int)
    spans = {}
    for fields, count in points:
        if fields["t"] not in COUNTED_TYPES:
            continue
        rel = rtl_file(fields["f"], rtl_dir, root)
        if rel is None:
            continue
        key = (rel, int(fields["l"]), int(fields.get("n", "0")), fields["t"], fields.get("o", ""))
        merged[key] += count
        spans[key] = fields.get("S", fields["l"])
    return merged, spans


def raw_totals(points, rtl_dir, root):
    """Hit and total of the RTL points per type, keyed as verilator_coverage keys them."""
    totals = {t: [0, 0] for t in COUNTED_TYPES}
    for fields, count in points:
        if fields["t"] in COUNTED_TYPES and rtl_file(fields["f"], rtl_dir, root):
            totals[fields["t"]][0] += count > 0
            totals[fields["t"]][1] += 1
    return totals


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Entries FILE | POINTS | ANCHOR | REASON of the exclusion list."""
    entries = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split("|")]
            if len(parts) != 4 or not all(parts):
                raise CoverageError(f"{path}:{number}: not FILE | POINTS | ANCHOR | REASON")
            pattern, kinds, anchor, reason = parts
            if len(reason.split()) < 3:
                raise CoverageError(f"{path}:{number}: the reason is missing or too short")
            kinds = [kind.strip() for kind in kinds.split(",")]
            for kind in kinds:
                if kind != "*" and not re.fullmatch(r"(line|branch)/[a-z_]+", kind):
                    raise CoverageError(f"{path}:{number}: point kind {kind!r} is not TYPE/COMMENT or *")
            entries.append({"where": f"{path}:{number}", "file": pattern, "kinds": kinds,
                            "anchor": anchor, "reason": reason, "used": 0})
    return entries


def unsynthesized_lines(lines):
    """Numbers of the lines inside `ifndef SYNTHESIS, up to its `else or `endif."""
    inside = set()
    stack = []
    for number, text in enumerate(lines, 1):
        words = text.split()
        head = words[0] if words else ""
        if head in ("`ifdef", "`ifndef"):
            stack.append(head == "`ifndef" and len(words) > 1 and words[1] == "SYNTHESIS")
        elif head == "`else" and stack:
            stack[-1] = False
        elif head == "`endif" and stack:
            stack.pop()
        elif any(stack):
            inside.add(number)
    return inside


def normalized(text):
    return " ".join(text.split())


def apply_exclusions(merged, entries, root):
    """Excluded keys with the entry that excludes each."""
    sources = {}
    excluded = {}
    for key in merged:
        rel, line, _, kind, comment = key
        if rel not in sources:
            with open(os.path.join(root, rel), encoding="utf-8") as source:
                lines = source.read().splitlines()
            sources[rel] = (lines, unsynthesized_lines(lines))
        lines, sim_only = sources[rel]
        text = normalized(lines[line - 1]) if 0 < line <= len(lines) else ""
        for entry in entries:
            if not fnmatch.fnmatch(rel, entry["file"]):
                continue
            if "*" not in entry["kinds"] and f"{kind}/{comment}" not in entry["kinds"]:
                continue
            if entry["anchor"] == "`ifndef SYNTHESIS":
                hit = line in sim_only
            else:
                hit = normalized(entry["anchor"]) in text
            if hit:
                excluded[key] = entry
                entry["used"] += 1
                break
    return excluded


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else None


def figure(hit, total):
    value = percent(hit, total)
    return f"{hit:>4}/{total:<4} {'-':>6}" if value is None else f"{hit:>4}/{total:<4} {value:5.1f}%"


def coverage_table(merged, excluded, rtl_files):
    """Per file [line hit, line total, branch hit, branch total, excluded]."""
    table = {name: [0, 0, 0, 0, 0] for name in rtl_files}
    for key, count in merged.items():
        row = table.setdefault(key[0], [0, 0, 0, 0, 0])
        if key in excluded:
            row[4] += 1
            continue
        base = 0 if key[3] == "line" else 2
        row[base] += count > 0
        row[base + 1] += 1
    return table


def report(merged, spans, excluded, rtl_files, root, minimum, runs):
    table = coverage_table(merged, excluded, rtl_files)
    out = []
    out.append(f"{'file':<28} {'line':>17} {'branch':>17} {'excluded':>9}")
    total = [0, 0, 0, 0, 0]
    for name in sorted(table):
        row = table[name]
        total = [a + b for a, b in zip(total, row)]
        out.append(f"{name:<28} {figure(row[0], row[1]):>17} {figure(row[2], row[3]):>17} {row[4]:>9}")
    out.append(f"{'total':<28} {figure(total[0], total[1]):>17} {figure(total[2], total[3]):>17} {total[4]:>9}")
    bare = coverage_table(merged, {}, rtl_files)
    bare = [sum(row[i] for row in bare.values()) for i in range(4)]
    out.append(f"{'total without exclusions':<28} {figure(bare[0], bare[1]):>17} {figure(bare[2], bare[3]):>17}")

    out.append("")
    out.append("uncovered points")
    sources = {}
    missed = [key for key, count in sorted(merged.items()) if count == 0 and key not in excluded]
    for key in missed:
        rel, line = key[0], key[1]
        if rel not in sources:
            with open(os.path.join(root, rel), encoding="utf-8") as source:
                sources[rel] = source.read().splitlines()
        text = normalized(sources[rel][line - 1]) if line <= len(sources[rel]) else ""
        out.append(f"  {rel}:{line} {key[3]}/{key[4]} lines {spans[key]}: {text[:70]}")
    if not missed:
        out.append("  none")

    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    problems = []
    if line_figure is None or branch_figure is None:
        problems.append("no line or branch point of rtl/ was measured")
    else:
        if line_figure < minimum:
            problems.append(f"line coverage {line_figure:.1f}% is below {minimum:g}%")
        if branch_figure < minimum:
            problems.append(f"branch coverage {branch_figure:.1f}% is below {minimum:g}%")
    failed_runs = [run for run in runs if not run["verdict"].startswith("PASS")]
    if failed_runs:
        problems.append(f"{len(failed_runs)} of {len(runs)} runs failed")
    return out, total, problems


# -----------------------------------------------------------------------------
# Builds and runs
# -----------------------------------------------------------------------------
def unit_top(name):
    return name if name.startswith("dmg_") and name.endswith("_tb") else f"dmg_{name}_tb"


def run_command(command, log, timeout, cwd):
    start = time.monotonic()
    with open(log, "w", encoding="utf-8") as out:
        out.write(" ".join(shlex.quote(word) for word in command) + "\n")
        out.flush()
        try:
            rc = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            rc = 124
        except OSError as error:
            out.write(f"{error}\n")
            rc = 127
    return rc, time.monotonic() - start


def build(spec, args):
    os.makedirs(spec["dir"], exist_ok=True)
    command = [args.verilator, *BUILD_FLAGS, "-j", str(args.jobs), f"+define+DMG_M={args.m}",
               "-f", spec["list"], "--top-module", spec["top"], "--Mdir", spec["dir"], "-o", spec["top"]]
    command += shlex.split(args.build_args)
    rc, seconds = run_command(command, os.path.join(spec["dir"], "build.log"), args.build_timeout, args.root)
    spec["build_seconds"] = seconds
    spec["built"] = rc == 0 and os.access(os.path.join(spec["dir"], spec["top"]), os.X_OK)
    spec["build_rc"] = rc
    return spec


def sim_verdict(rc, log):
    passed = failed = None
    errors = 0
    with open(log, encoding="utf-8", errors="replace") as text:
        for line in text:
            match = CLOSING_COUNT.search(line.rstrip("\n"))
            if match:
                passed, failed = int(match.group(2)), int(match.group(3))
            errors += "%Error" in line
    if rc == 124:
        return "FAIL time-out"
    if rc != 0:
        return f"FAIL exit code {rc}"
    # Under +verilator+error+limit a failed assertion leaves the exit code 0
    if errors:
        return f"FAIL {errors} errors in the log"
    if passed is None:
        return "FAIL no closing count"
    if failed:
        return f"FAIL {failed} failed"
    if passed == 0:
        return "FAIL nothing checked"
    return f"PASS {passed} passed"


def simulate(run, args):
    binary = os.path.join(run["build"]["dir"], run["build"]["top"])
    log = os.path.join(args.build, "runs", run["name"] + ".log")
    data = os.path.join(args.build, "runs", run["name"] + ".dat")
    if os.path.exists(data):
        os.remove(data)
    if not run["build"]["built"]:
        run.update(verdict="FAIL testbench did not build", seconds=0.0, data=None)
        return run
    if run.get("error"):
        run.update(verdict=f"FAIL {run['error']}", seconds=0.0, data=None)
        return run
    command = [binary, f"+verilator+seed+{run['seed']}", *run["args"],
               f"+verilator+coverage+file+{data}"]
    if args.error_limit:
        command.append(f"+verilator+error+limit+{args.error_limit}")
    rc, seconds = run_command(command, log, args.timeout, args.root)
    verdict = sim_verdict(rc, log)
    if not os.path.exists(data):
        verdict = "FAIL no coverage data" if verdict.startswith("PASS") else verdict + ", no coverage data"
    run.update(verdict=verdict, seconds=seconds, data=data if os.path.exists(data) else None, log=log)
    return run


def list_runs(tests_list, m, top_build):
    """Runs of the tests.list lines at M = m, NAME SEED M [ARG ...]."""
    runs = []
    with open(tests_list, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or not words[1].isdigit() or not words[2].isdigit():
                runs.append({"name": f"list-{number}-badline", "seed": 0, "args": [], "build": top_build,
                             "error": f"line {number} of {tests_list} is not NAME SEED M [ARG ...]"})
                continue
            name, seed, line_m, extra = words[0], int(words[1]), int(words[2]), words[3:]
            if line_m != m:
                continue
            run = {"name": f"list-{number}-{name}-s{seed}-m{m}", "seed": seed,
                   "args": [f"+TEST={name}"], "build": top_build}
            for word in extra:
                if word == "random-init":
                    run["args"] += RANDOM_INIT_ARGS
                elif word.startswith("+"):
                    run["args"].append(word)
                else:
                    run["error"] = f"bad word {word}"
            runs.append(run)
    return runs


def measure(args):
    start = time.monotonic()
    os.makedirs(os.path.join(args.build, "runs"), exist_ok=True)
    top = {"name": "top", "list": args.tb_list, "top": args.tb_top, "dir": os.path.join(args.build, "top")}
    units = []
    for path in sorted(glob.glob(os.path.join(args.root, args.unit_dir, "*.f"))):
        name = os.path.splitext(os.path.basename(path))[0]
        units.append({"name": f"unit-{name}", "list": os.path.relpath(path, args.root),
                      "top": unit_top(name), "dir": os.path.join(args.build, f"unit-{name}")})

    builds = [top, *units]
    for spec in builds:
        build(spec, args)
        state = "built" if spec["built"] else f"did not build (exit code {spec['build_rc']})"
        print(f"{spec['name']}: {state} in {spec['build_seconds']:.0f} s, log {spec['dir']}/build.log", flush=True)
    build_seconds = time.monotonic() - start

    runs = list_runs(os.path.join(args.root, args.tests_list), args.m, top)
    for spec in units:
        if spec["built"]:
            runs.append({"name": f"{spec['name']}-s{args.unit_seed}-m{args.m}", "seed": args.unit_seed,
                         "args": [], "build": spec})
    if not any(run["build"] is top for run in runs):
        runs.append({"name": "missing-tests", "seed": 0, "args": [], "build": top,
                     "error": f"{args.tests_list} holds no run at M = {args.m}"})

    run_start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = list(pool.map(lambda run: simulate(run, args), runs))
    for run in runs:
        print(f"{run['verdict'].split()[0]} {run['name']} ({run['verdict']}, {run['seconds']:.1f} s)", flush=True)
    run_seconds = time.monotonic() - run_start

    merged_data = os.path.join(args.build, "merged.dat")
    inputs = [run["data"] for run in runs if run["data"]]
    if not inputs:
        raise CoverageError("no run wrote coverage data")
    rc, _ = run_command([args.verilator_coverage, "--write", merged_data, *inputs],
                        os.path.join(args.build, "merge.log"), args.timeout, args.root)
    if rc != 0:
        raise CoverageError(f"verilator_coverage could not merge the data, see {args.build}/merge.log")
    rc, _ = run_command([args.verilator_coverage, "--annotate", os.path.join(args.build, "annotate"),
                         "--annotate-min", "1", merged_data],
                        os.path.join(args.build, "annotate.log"), args.timeout, args.root)
    if rc != 0:
        raise CoverageError(f"verilator_coverage could not annotate the sources, see {args.build}/annotate.log")
    timing = {"builds": builds, "build_seconds": build_seconds, "run_seconds": run_seconds,
              "total_seconds": time.monotonic() - start}
    return merged_data, runs, timing


def check_against_verilator(points, args):
    """Totals of this parser against verilator_coverage on the same RTL points."""
    mine = raw_totals(points, args.rtl_dir, args.root)
    with tempfile.NamedTemporaryFile("w", suffix=".dat", dir=args.build, delete=False,
                                     encoding="utf-8") as subset:
        with open(args.merged, encoding="utf-8") as data:
            for line in data:
                if line.startswith("#") or not line.strip():
                    subset.write(line)
                    continue
                fields, _ = parse_point(line, args.merged)
                if fields["t"] in COUNTED_TYPES and rtl_file(fields["f"], args.rtl_dir, args.root):
                    subset.write(line)
    try:
        summary = subprocess.run([args.verilator_coverage, "--report", "summary", subset.name],
                                 capture_output=True, text=True, check=False, cwd=args.root)
    finally:
        os.remove(subset.name)
    if summary.returncode != 0:
        raise CoverageError(f"verilator_coverage --report summary failed: {summary.stderr.strip()}")
    for kind in COUNTED_TYPES:
        match = re.search(rf"^\s*{kind}\s*:\s*[0-9.]+%\s*\(\s*([0-9]+)/\s*([0-9]+)\)", summary.stdout, re.M)
        if not match:
            raise CoverageError(f"verilator_coverage gave no {kind} summary")
        theirs = [int(match.group(1)), int(match.group(2))]
        if theirs != mine[kind]:
            raise CoverageError(f"{kind} points of rtl/: {mine[kind]} read here, {theirs} by verilator_coverage")


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def point_line(name, line, column, kind, comment, count, hier="t.u"):
    fields = [("f", name), ("l", str(line)), ("n", str(column)), ("t", kind),
              ("page", f"v_{kind}/m"), ("o", comment), ("S", str(line)), ("h", hier)]
    return "C '" + "".join(f"\x01{key}\x02{value}" for key, value in fields) + f"' {count}\n"


def selftest():
    passes = failures = 0

    def check(ok, what):
        nonlocal passes, failures
        if ok:
            passes += 1
        else:
            failures += 1
            print(f"selftest: {what} failed")

    with tempfile.TemporaryDirectory() as root:
        os.makedirs(os.path.join(root, "rtl"))
        with open(os.path.join(root, "rtl", "a.sv"), "w", encoding="utf-8") as source:
            source.write("module a;\n  if (x) begin\n  end\n`ifndef SYNTHESIS\n  assert (y);\n`endif\n"
                         "  if (VARIANT_A) y = 1;\nendmodule\n")
        data = "# SystemC::Coverage-3\n"
        data += point_line("rtl/a.sv", 2, 5, "branch", "if", 3, "t.u0")
        data += point_line("rtl/a.sv", 2, 5, "branch", "if", 0, "t.u1")
        data += point_line("rtl/a.sv", 2, 6, "branch", "else", 0)
        data += point_line("rtl/a.sv", 3, 3, "line", "block", 1)
        data += point_line("rtl/a.sv", 5, 3, "line", "block", 0)
        data += point_line("rtl/a.sv", 7, 3, "branch", "if", 0)
        data += point_line("rtl/a.sv", 7, 4, "branch", "else", 5)
        data += point_line("dv/tb.sv", 1, 1, "line", "block", 0)
        data += point_line("rtl/a.sv", 3, 1, "covergroup", "", 0)
        path = os.path.join(root, "x.dat")
        with open(path, "w", encoding="utf-8") as out:
            out.write(data)
        points = read_points(path)
        check(len(points) == 9, "parse of nine points")
        merged, spans = merge_by_source(points, "rtl", root)
        check(len(merged) == 6, "merge over instances and types")
        check(merged[("rtl/a.sv", 2, 5, "branch", "if")] == 3, "sum over instances")
        check(raw_totals(points, "rtl", root) == {"line": [1, 2], "branch": [2, 5]}, "raw totals")

        exclusions = os.path.join(root, "exclusions")
        with open(exclusions, "w", encoding="utf-8") as out:
            out.write("# comment\nrtl/*.sv | * | `ifndef SYNTHESIS | simulation-only checks here\n"
                      "rtl/a.sv | branch/if | if (VARIANT_A) | variant A only here\n"
                      "rtl/b.sv | * | never | entry that matches nothing\n")
        entries = read_exclusions(exclusions)
        excluded = apply_exclusions(merged, entries, root)
        check(len(excluded) == 2, "two exclusions applied")
        check(entries[2]["used"] == 0, "unused entry seen")
        table = coverage_table(merged, excluded, ["rtl/a.sv", "rtl/c.sv"])
        check(table["rtl/a.sv"] == [1, 1, 2, 3, 2], "figures of a file")
        check(table["rtl/c.sv"] == [0, 0, 0, 0, 0], "file without points")
        _, total, problems = report(merged, spans, excluded, ["rtl/a.sv"], root, 90.0, [{"verdict": "PASS 1"}])
        check(total[:4] == [1, 1, 2, 3] and len(problems) == 1, "branch miss fails")
        _, _, problems = report(merged, spans, excluded, ["rtl/a.sv"], root, 50.0, [{"verdict": "FAIL x"}])
        check(len(problems) == 1 and "runs failed" in problems[0], "failed run fails")

        with open(exclusions, "w", encoding="utf-8") as out:
            out.write("rtl/a.sv | * | x |\n")
        try:
            read_exclusions(exclusions)
            check(False, "entry without reason refused")
        except CoverageError:
            check(True, "entry without reason refused")
        try:
            parse_point("C '\x01f\x02a.sv\x01l\x02x' 3", "here")
            check(False, "bad point refused")
        except CoverageError:
            check(True, "bad point refused")

        log = os.path.join(root, "log")
        with open(log, "w", encoding="utf-8") as out:
            out.write("x: 4 passed, 0 failed\n")
        check(sim_verdict(0, log) == "PASS 4 passed", "passing log")
        check(sim_verdict(1, log).startswith("FAIL"), "exit code fails")
        with open(log, "a", encoding="utf-8") as out:
            out.write("[5] %Error: a.sv:3: Assertion failed\n")
        check(sim_verdict(0, log) == "FAIL 1 errors in the log", "assertion under an error limit fails")
        with open(log, "w", encoding="utf-8") as out:
            out.write("0 passed, 0 failed\n")
        check(sim_verdict(0, log) == "FAIL nothing checked", "empty run fails")

        tests = os.path.join(root, "tests.list")
        with open(tests, "w", encoding="utf-8") as out:
            out.write("# x\nt_a 1 32 +X=1\nt_b 2 256\nt_c 3 32 random-init\nt_d 4 32 oops\nbad\n")
        runs = list_runs(tests, 32, {"name": "top"})
        check([run["name"] for run in runs] == ["list-2-t_a-s1-m32", "list-4-t_c-s3-m32",
                                                "list-5-t_d-s4-m32", "list-6-badline"], "tests.list runs")
        check(runs[1]["args"] == ["+TEST=t_c", *RANDOM_INIT_ARGS], "random-init")
        check("error" in runs[2] and "error" in runs[3], "bad lines fail")
        check(unit_top("exit") == "dmg_exit_tb" and unit_top("dmg_x_tb") == "dmg_x_tb", "unit tops")

    print(f"selftest: {passes} passed, {failures} failed")
    return failures == 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Verilator line and branch coverage of rtl/")
    parser.add_argument("--selftest", action="store_true", help="check the parser and the verdicts")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--m", type=int, default=32)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--build-args", default="", help="more Verilator options")
    parser.add_argument("--tests-list", default="dv/tests.list")
    parser.add_argument("--tb-list", default="dv/top.f")
    parser.add_argument("--tb-top", default="dmg_tb_top")
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--unit-seed", type=int, default=1)
    parser.add_argument("--rtl-dir", default="rtl")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions")
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch figure in percent")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per run")
    parser.add_argument("--build-timeout", type=int, default=900, help="seconds per build")
    parser.add_argument("--error-limit", type=int, default=0, help="+verilator+error+limit+N on every run")
    parser.add_argument("--report-only", action="store_true", help="report the merged data of the last run")
    args = parser.parse_args()

    if args.selftest:
        return 0 if selftest() else 1

    args.root = os.path.abspath(args.root)
    args.build = os.path.abspath(os.path.join(args.root, args.build))
    args.merged = os.path.join(args.build, "merged.dat")
    try:
        entries = read_exclusions(os.path.join(args.root, args.exclusions))
        if args.report_only:
            runs, timing = [], None
            if not os.path.exists(args.merged):
                raise CoverageError(f"{args.merged} is missing, run the coverage first")
        else:
            args.merged, runs, timing = measure(args)
        points = read_points(args.merged)
        check_against_verilator(points, args)
        merged, spans = merge_by_source(points, args.rtl_dir, args.root)
        excluded = apply_exclusions(merged, entries, args.root)
        rtl_files = sorted(os.path.relpath(path, args.root)
                           for pattern in ("*.sv", "*.svh")
                           for path in glob.glob(os.path.join(args.root, args.rtl_dir, pattern)))
        lines, total, problems = report(merged, spans, excluded, rtl_files, args.root, args.min, runs)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"coverage FAIL: {error}")
        return 1

    for entry in entries:
        if not entry["used"]:
            problems.append(f"exclusion {entry['where']} matches no point")

    head = [f"Line and branch coverage of {args.rtl_dir}/ at M = {args.m}",
            "line: Verilator line points (block, if, else, elsif, case), "
            "branch: Verilator branch points (if/else, cond_then/cond_else), "
            "each source point counted once over instances and parameter sets", ""]
    if runs:
        passed = sum(run["verdict"].startswith("PASS") for run in runs)
        head.append(f"runs: {passed} passed, {len(runs) - passed} failed")
        for run in runs:
            head.append(f"  {run['verdict'].split()[0]} {run['name']} {' '.join(run['args'])} "
                        f"({run['verdict']}, {run['seconds']:.1f} s)")
    if timing:
        for spec in timing["builds"]:
            state = "built" if spec["built"] else "did not build, left out"
            head.append(f"build {spec['name']}: {state} in {spec['build_seconds']:.0f} s")
        head.append(f"time: builds {timing['build_seconds']:.0f} s, runs {timing['run_seconds']:.0f} s, "
                    f"total {timing['total_seconds']:.0f} s")
    head.append("")
    lines = head + lines + ["", "exclusions"]
    for entry in entries:
        lines.append(f"  {entry['used']:>4} points: {entry['file']} {','.join(entry['kinds'])} "
                     f"{entry['anchor']}: {entry['reason']}")
    verdict = "FAIL" if problems else "PASS"
    lines += [""] + [f"problem: {problem}" for problem in problems]
    lines.append(f"coverage {verdict}: line {percent(total[0], total[1]) or 0:.1f}% "
                 f"branch {percent(total[2], total[3]) or 0:.1f}% (least {args.min:g}%)")
    with open(os.path.join(args.build, "report.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
