#!/usr/bin/env python3
# =============================================================================
# dmg_mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================
"""Deliberate test bugs: each mutant is one line of a unit changed by one
operator, applied to a copy of the repository and run against one test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
FIELDS = ["id", "class", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!", ""),
    (r"~", ""),
    (r"'1", "'0"),
    (r"'0", "'1"),
]

# Units, their class and the test that runs against their mutants
UNITS = {
    "rtl/dmg_slotter.sv":         ("control", "top:t_corners"),
    "rtl/dmg_sequencer.sv":       ("control", "top:t_corners"),
    "rtl/dmg_code_table.sv":      ("control", "top:t_all_t"),
    "rtl/dmg_exit.sv":            ("control", "top:t_corners"),
    "rtl/dmg_exit_syndrome.sv":   ("control", "top:t_corners"),
    "rtl/dmg_regfile.sv":         ("control", "top:t_regs"),
    "rtl/dmg_reg_events.sv":      ("control", "top:t_regs"),
    "rtl/dmg_qsn_shifter.sv":     ("data",    "unit:qsn_shifter"),
    "rtl/dmg_qsn_network.sv":     ("data",    "unit:qsn_shifter"),
    "rtl/dmg_check_unit.sv":      ("data",    "unit:row_processor"),
    "rtl/dmg_row_processor.sv":   ("data",    "unit:row_processor"),
    "rtl/dmg_llr_store.sv":       ("data",    "unit:delta_writeback"),
    "rtl/dmg_msg_store.sv":       ("data",    "unit:msg_store"),
    "rtl/dmg_delta_writeback.sv": ("data",    "unit:delta_writeback"),
    "rtl/dmg_enc_input.sv":       ("control", "top:t_codec_random"),
    "rtl/dmg_encoder.sv":         ("data",    "top:t_codec_random"),
    "rtl/dmg_codec_top.sv":       ("control", "top:t_codec_walk"),
    "rtl/dmg_settle.sv":          ("control", "unit:control"),
}

# Tests of the variant A lines of a shared unit, named by --units PATH:REGEX
VARIANT_A_TESTS = {
    "rtl/dmg_regfile.sv":    "top:t_codec_regs",
    "rtl/dmg_reg_events.sv": "top:t_codec_regs",
}

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|for\b|"
                  r"assert|assume|cover|property|endproperty|sequence)|\$|\|->|\|=>|##")


def candidates(path):
    """Lines of logic that one operator of the list can change. The condition
    of a generate if at module level, up to its begin, is elaboration and no
    logic, so it is left out."""
    lines = []
    in_checks = False
    in_generate_if = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0].rstrip("\n")
            if re.search(r"^\s*`(ifdef|ifndef)\s+(SYNTHESIS|VERILATOR)|^\s*//\s*Assertions\s*$", text):
                in_checks = True
            if re.match(r"^  (if|end else if) \(", code):
                in_generate_if = True
            if in_generate_if:
                in_generate_if = not re.search(r"\bbegin\b", code)
                continue
            if in_checks or not code.strip() or SKIP.search(code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                lines.append((number, code))
    return lines


def changed_lines(path, revision):
    """Lines of the working copy of path added or changed since revision,
    whitespace-only edits left out."""
    result = subprocess.run(["git", "-C", ROOT, "diff", "-w", "-U0", revision, "--", path],
                            capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        lines.update(range(first, first + int(match.group(2) or 1)))
    return lines


def mutate(code):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1)
    return None


def read_highest():
    """Highest id ever drawn, so that the id of a row that left stays unused."""
    if not os.path.exists(TABLE):
        return 0
    with open(TABLE) as handle:
        for line in handle:
            match = re.match(r"^# Highest id drawn: (\d+)", line)
            if match:
                return int(match.group(1))
    return 0


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows, highest=0):
    highest = max([int(row["id"]) for row in rows] + [highest])
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL mutants, each applied to a copy.\n")
        handle.write("# Drawn by dv/mutants/dmg_mutants.py draw; rows are only added.\n")
        handle.write(f"# Highest id drawn: {highest}; the id of a row that left is not reused.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuf_pick(items, count, seed):
    """Draw with shuf from a fixed random source so the draw repeats."""
    source = os.path.join("/tmp", f"dmg_mutant_seed_{seed}")
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    rows = read_table()

    # A unit given as PATH:REGEX contributes only its lines that match REGEX
    chosen = {}
    for unit in args.units:
        path, _, pattern = unit.partition(":")
        chosen[path] = re.compile(pattern) if pattern else None

    # A unit given as PATH=TEST runs the rows of this draw against TEST
    tests = dict(item.split("=", 1) for item in args.tests)

    # Rows are matched by their text, because edits above a line move it
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [read_highest()]) + 1
    shares = {"control": (args.count + 1) // 2, "data": args.count // 2}
    if args.shares:
        shares = dict(zip(("control", "data"), args.shares))
    for unit_class in ("control", "data"):
        pool = []
        for path, (kind, _) in UNITS.items():
            if kind != unit_class or path not in chosen:
                continue
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().splitlines()
            changed = changed_lines(path, args.changed) if args.changed else None
            for number, code in candidates(path):
                if chosen[path] is not None and not chosen[path].search(code):
                    continue
                if changed is not None and number not in changed:
                    continue
                if (path, text[number - 1].strip()) not in taken:
                    pool.append(f"{path}:{number}")
        for item in shuf_pick(pool, shares[unit_class], args.seed):
            path, number = item.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.read().splitlines()[int(number) - 1]
            new = mutate(old.split("//")[0].rstrip()) or ""
            test = VARIANT_A_TESTS[path] if chosen[path] is not None else UNITS[path][1]
            test = tests.get(path, test)
            rows.append({"id": str(next_id), "class": unit_class, "file": path, "line": number,
                         "old": old.strip(), "new": new.strip(), "test": test})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {os.path.relpath(TABLE, ROOT)}")


def locate(lines, row):
    """Index of the drawn line, only at its number. Another line with the same
    text may be the nearer one after an edit, so a moved row is not guessed
    at: its number is updated in the table by hand."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    return None


def check(args):
    """Rows whose text is not at their line, with the lines that hold it."""
    moved = 0
    for row in read_table():
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.read().splitlines()
        if locate(lines, row) is not None:
            continue
        moved += 1
        matches = [str(n + 1) for n, text in enumerate(lines) if text.strip() == row["old"]]
        where = "text at lines " + ", ".join(matches) if matches else "text gone"
        print(f"mutant {row['id']:>3} {row['file']}:{row['line']} moved, {where}")
    print(f"{moved} rows not at their line")
    return 1 if moved else 0


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def read_waivers():
    """Survivors proved equivalent or waived, at most two, each with a reason."""
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    number, reason = line.rstrip("\n").split("\t", 1)
                    waivers[number] = reason
    return waivers


def read_equivalent():
    """Survivors with a complete equivalence proof, each rerun here."""
    proofs = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    number, proof = line.rstrip("\n").split("\t")[:2]
                    proofs[number] = proof
    return proofs


def prove(proof, work, results=None):
    """Run one SymbiYosys proof, given as FILE or FILE TASK; only a pass counts.
    Without a task every task of the file runs, each in its own folder. With
    results, the proof is not run again: the result that make formal left for
    it there must be a pass of the same file and task."""
    path, _, task = proof.partition(" ")
    name = os.path.basename(path).replace(".sby", "")
    if results:
        try:
            with open(os.path.join(results, name + ".result")) as handle:
                verdict = handle.readline()
        except OSError:
            return False
        return verdict.startswith(f"PASS proved {proof},")
    folder = os.path.join(work, "proof_" + name)
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    result = subprocess.run(["sby", "-f", "-j", "1", "--prefix", folder, os.path.join(ROOT, path)] + task.split(),
                            cwd=ROOT, capture_output=True, text=True, env=environment)
    return result.returncode == 0


def run_one(row, work):
    tree = os.path.join(work, f"mutant_{row['id']}")
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", "build-*", ".git"))
    if not apply(row, tree):
        return row, "line moved or gone", ""
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", tree, "mutant-test",
                             f"MUTANT_TEST={row['test']}"], capture_output=True, text=True)
    shutil.rmtree(tree, ignore_errors=True)
    log = result.stdout + result.stderr
    markers = re.findall(r"^MUTANT-([A-Z-]+)$", result.stdout, re.MULTILINE)
    verdicts = {"KILLED": "killed", "SURVIVED": "SURVIVED", "TIME-OUT": "time-out, no kill"}
    if result.returncode != 0 or not markers:
        return row, "no build", log
    return row, verdicts.get(markers[-1], "no build"), log


def run(args):
    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    waivers = read_waivers()
    proofs = read_equivalent()
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers, at most two are allowed")
        return 1
    killed = survived = broken = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.work), rows))
    for row, verdict, log in outcomes:
        with open(os.path.join(args.work, f"mutant_{row['id']}.log"), "w") as handle:
            handle.write(log)
        if verdict == "killed":
            killed += 1
        elif verdict in ("line moved or gone", "no build"):
            broken += 1
        elif row["id"] in proofs and prove(proofs[row["id"]], args.work, args.proofs):
            verdict += f", proved equivalent by {proofs[row['id']]}"
            killed += 1
        elif row["id"] in waivers:
            verdict += f", waived: {waivers[row['id']]}"
            killed += 1
        else:
            survived += 1
        print(f"mutant {row['id']:>3} {row['class']:<8} {row['file']}:{row['line']} {verdict}")
    print(f"{killed} passed, {survived + broken} failed")
    return 1 if survived or broken else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    parser_draw = sub.add_parser("draw")
    parser_draw.add_argument("--count", type=int, default=30)
    parser_draw.add_argument("--seed", type=int, default=2026)
    parser_draw.add_argument("--units", nargs="+", default=list(UNITS))
    parser_draw.add_argument("--shares", nargs=2, type=int, metavar=("CONTROL", "DATA"),
                             help="rows of each class, instead of half of --count each")
    parser_draw.add_argument("--changed", metavar="REVISION",
                             help="draw only lines added or changed since REVISION")
    parser_draw.add_argument("--tests", nargs="+", default=[], metavar="PATH=TEST",
                             help="test of the rows drawn from PATH, instead of its usual one")
    sub.add_parser("check")
    parser_run = sub.add_parser("run")
    parser_run.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser_run.add_argument("--only", nargs="*")
    parser_run.add_argument("--jobs", type=int, default=4)
    parser_run.add_argument("--proofs", metavar="FOLDER",
                            help="take the equivalence proofs from the results of make formal in FOLDER")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    os.makedirs(args.work, exist_ok=True)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
