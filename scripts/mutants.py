#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw mutants into dv/mutants.tsv, or run the table.

draw picks lines once with shuf and a fixed random source, then gives each
line one fault from a fixed operator list, and appends the rows. run applies
each row of a joined unit to a copy of rtl/ and runs the row's test on it.
"""

import argparse
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jobs  # noqa: E402
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants_units.txt")
TESTS = os.path.join(ROOT, "dv", "tests.list")
RANDOM_SOURCE = os.path.join(ROOT, "dv", "tests", "cases", "mutants_random_source.bin")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
MAX_WAIVED = 2
REMOVED = ";"

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# Each operator rewrites the first match outside brackets in the code part of
# a line. The order is fixed; a line's operator is chosen among those that
# apply by a hash of its file and text, so a redraw gives the same fault.
SUBSTITUTIONS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"(?<![=!])!=(?!=)", "=="),
    ("lt_to_le", r"(?<=\s)<(?=\s)", "<="),
    ("gt_to_ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge_to_gt", r"(?<=\s)>=(?=\s)", ">"),
    ("add_to_sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub_to_add", r"(?<=\s)-(?=\s)", "+"),
    ("and_to_or", r"(?<=\s)&(?=\s)", "|"),
    ("or_to_and", r"(?<=\s)\|(?=\s)", "&"),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("xor_to_xnor", r"(?<![~])\^(?![~])", "~^"),
    ("drop_bitnot", r"~(?![\^&|])", ""),
    ("drop_lognot", r"!(?!=)", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("shl_to_shr", r"(?<!<)<<(?![<=])", ">>"),
    ("shr_to_shl", r"(?<!>)>>(?![>=])", "<<"),
]
OPERATOR_NAMES = [name for name, _, _ in SUBSTITUTIONS] + [
    "const_plus_one", "invert_if", "drop_reset_assign"]

DECLARATION = re.compile(
    r"^(input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|module|"
    r"endmodule|function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|"
    r"default|for|`|\)|\(|\.)")
CONTROL = re.compile(r"\b(always|if|else|case|casez|casex)\b|state")
RESET_TEST = re.compile(r"\bif\s*\(\s*(!|~)\s*rst_n\s*\)")


def code_part(text):
    return text.split("//")[0].rstrip()


def outside_brackets(code, start):
    depth = 0
    for char in code[:start]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def substitute(code, pattern, replacement):
    for match in re.finditer(pattern, code):
        if outside_brackets(code, match.start()):
            return code[:match.start()] + replacement + code[match.end():]
    return None


def const_plus_one(code):
    for match in re.finditer(r"(?<![\w'.$])(\d+)'([dh])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])",
                             code):
        if not outside_brackets(code, match.start()):
            continue
        if match.group(1):
            base = 10 if match.group(2) == "d" else 16
            value = int(match.group(3).replace("_", ""), base) + 1
            width = int(match.group(1))
            if value >= 1 << width:
                continue
            digits = str(value) if base == 10 else format(value, "x")
            text = f"{match.group(1)}'{match.group(2)}{digits}"
        else:
            text = str(int(match.group(4)) + 1)
        return code[:match.start()] + text + code[match.end():]
    return None


def invert_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end():index]
                return code[:match.end()] + "!(" + condition + ")" + code[index:]
    return None


def in_reset_branch(lines, number):
    for back in range(number - 2, max(number - 20, 0) - 1, -1):
        text = code_part(lines[back])
        if RESET_TEST.search(text):
            return True
        if re.search(r"\belse\b|\balways\b|\bend\s+else\b", text):
            return False
    return False


def drop_reset_assign(code, lines, number):
    if re.match(r"^\s*\w+(\[[^\]]*\])?\s*<=[^;]*;\s*$", code) and in_reset_branch(lines, number):
        return REMOVED
    return None


def mutations(lines, number):
    """All (operator, new code) pairs that apply to line number (1-based)."""
    code = code_part(lines[number - 1]).strip()
    found = []
    for name, pattern, replacement in SUBSTITUTIONS:
        new = substitute(code, pattern, replacement)
        if new is not None and new != code:
            found.append((name, new))
    for name, function in (("const_plus_one", const_plus_one), ("invert_if", invert_if)):
        new = function(code)
        if new is not None:
            found.append((name, new))
    new = drop_reset_assign(code, lines, number)
    if new is not None:
        found.append(("drop_reset_assign", new))
    return found


def candidate(lines, number):
    code = code_part(lines[number - 1]).strip()
    if not code or code.startswith("//"):
        return False
    if DECLARATION.match(code) and "=" not in code:
        return False
    if re.match(r"^(localparam|parameter|for)\b", code):
        return False
    return bool(mutations(lines, number))


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
HEADER = """\
# =============================================================================
# mutants.tsv : planted RTL faults for the mutant check
# =============================================================================
# Every row is a deliberate test bug: a one-line fault that scripts/mutants.py
# applies to a copy of rtl/ to show that the named test catches it. None of
# them is ever part of the design. Rows are only appended by draws. A row
# leaves the table only when its mutant does not build or its line is gone.
# A new text of ";" removes the statement. Status is open until a run,
# "equivalent: proof" for a survivor proved equivalent by a proof of make
# formal, or "waived: reason" for at most two survivors.
"""


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: malformed row: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def joined_units():
    units = set()
    if os.path.exists(UNITS):
        with open(UNITS) as handle:
            for line in handle:
                line = line.split("#")[0].strip()
                if line:
                    units.add(line.split()[0])
    return units


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def shuf(items, count):
    if count <= 0 or not items:
        return []
    if not os.path.exists(RANDOM_SOURCE):
        sys.exit(f"mutants: random source {RANDOM_SOURCE} is missing")
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw(args):
    tests = {test.name for test in run_tests.read_list(run_tests.list_files(TESTS))}
    if args.test not in tests:
        sys.exit(f"mutants: test {args.test} is not in the test list")
    patterns = args.files or [f"rtl/ctc_{args.unit}.v", f"rtl/ctc_{args.unit}_*.v"]
    files = sorted({os.path.relpath(path, ROOT) for pattern in patterns
                    for path in glob.glob(os.path.join(ROOT, pattern))})
    if not files:
        sys.exit(f"mutants: no RTL files for unit {args.unit}")

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, other = [], []
    file_lines = {}
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        file_lines[path] = lines
        for number in range(1, len(lines) + 1):
            if (path, str(number)) in taken or not candidate(lines, number):
                continue
            key = f"{path}:{number}"
            (control if CONTROL.search(code_part(lines[number - 1])) else other).append(key)

    if args.control_half:
        control_count = (args.count + 1) // 2
        picked = shuf(control, control_count)
        picked += shuf(other, args.count - len(picked))
    else:
        picked = shuf(control + other, args.count)
    if len(picked) < args.count:
        sys.exit(f"mutants: only {len(picked)} candidate lines for {args.count} mutants")

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in picked:
        path, number = key.rsplit(":", 1)
        lines = file_lines[path]
        options = mutations(lines, int(number))
        digest = hashlib.sha256(key.encode()).digest()
        operator, new = options[digest[0] % len(options)]
        rows.append({
            "id": f"M{next_id:03d}", "unit": args.unit, "file": path, "line": number,
            "old": code_part(lines[int(number) - 1]).strip(), "new": new,
            "test": args.test, "status": "open"})
        print(f"M{next_id:03d} {path}:{number} {operator}")
        next_id += 1
    write_table(rows)
    return 0


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def apply(row, rtl_copy):
    """Write the mutated file into rtl_copy; returns an error text or None."""
    path = os.path.join(rtl_copy, os.path.relpath(row["file"], "rtl"))
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    matches = [index for index, line in enumerate(lines)
               if code_part(line).strip() == row["old"]]
    if 0 < number <= len(lines) and code_part(lines[number - 1]).strip() == row["old"]:
        index = number - 1
    elif len(matches) == 1:
        index = matches[0]
    else:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_one(row, tests, base, timeout):
    """Run one mutant; returns (outcome, detail, seconds)."""
    folder = os.path.join(base, row["id"])
    shutil.rmtree(folder, ignore_errors=True)
    rtl_copy = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), rtl_copy)
    problem = apply(row, rtl_copy)
    if problem:
        return "stale", problem, 0.0
    outcome, detail, seconds, _ = run_tests.run_test(
        tests[row["test"]], os.path.join(folder, "run"), rtl_copy, timeout)
    if outcome == "pass":
        return "survived", "test passed", seconds
    if outcome == "fail":
        return "killed", detail, seconds
    return outcome, detail, seconds


def run(args):
    rows = read_table()
    units = joined_units()
    tests = {test.name: test for test in run_tests.read_list(run_tests.list_files(TESTS))}
    selected = [row for row in rows if row["unit"] in units]
    if args.only:
        selected = [row for row in selected if row["id"] in args.only.split()]
    if not selected:
        print("mutants: no rows of a joined unit to run")
        return 1 if args.only else 0
    missing = sorted({row["test"] for row in selected if row["test"] not in tests})
    if missing:
        sys.exit(f"mutants: tests not in the list: {' '.join(missing)}")

    # Every named test must pass on the clean RTL before a kill means
    # anything. The clean runs go side by side with the mutants, longest
    # first, and no mutant is judged when one of them fails.
    base = os.path.abspath(args.build)
    cache = os.path.join(base, "sim-cache")
    runs = [("clean", name) for name in sorted({row["test"] for row in selected})]
    runs += [("mutant", row) for row in selected]
    test_seconds = jobs.read_seconds("test")
    mutant_seconds = jobs.read_seconds("mutant")

    def seconds(item):
        kind, what = item
        return test_seconds.get(what) if kind == "clean" else mutant_seconds.get(what["id"])

    def work(item):
        kind, what = item
        if kind == "clean":
            outcome, detail, took, _ = run_tests.run_test(
                tests[what], os.path.join(base, "clean", what), "rtl", args.timeout, cache)
            return outcome, detail, took
        return run_one(what, tests, base, args.timeout)

    def report(item, result):
        kind, what = item
        if kind == "clean" and result[0] != "pass":
            print(f"CLEAN FAIL {what}: {result[0]}: {result[1]}", flush=True)

    runs = jobs.longest_first(runs, seconds)
    slots = jobs.Slots(args.jobs)
    print(f"mutants: {len(selected)} mutants and {len(runs) - len(selected)} clean runs "
          f"on {slots.describe()}", flush=True)
    clean = [item for item in runs if item[0] == "clean"]
    shared = jobs.shared_builds(clean, lambda item: tests[item[1]].configuration, seconds)

    def group(item):
        return shared(item) if item[0] == "clean" else None

    outcomes = jobs.run_all(runs, work, lambda item: 1, report, slots, group)
    results = {}
    failures = 0
    for (kind, what), result in zip(runs, outcomes):
        if kind == "clean":
            failures += result[0] != "pass"
        else:
            results[what["id"]] = result
    if args.record:
        jobs.record_seconds("mutant", {key: value[2] for key, value in results.items()},
                            complete=not args.only)
    if failures:
        print("mutants: named tests fail on the clean RTL, no mutant was judged")
        return 1

    waived = [row for row in rows if row["status"].startswith("waived:")]
    bad = 0
    counts = {}
    for row in selected:
        outcome, detail, _ = results[row["id"]]
        counts[outcome] = counts.get(outcome, 0) + 1
        note = ""
        if outcome == "survived" and row["status"].startswith(("waived:", "equivalent:")):
            note = f"  ({row['status']})"
        elif outcome != "killed":
            bad += 1
        print(f"{row['id']}  {outcome:9s} {row['file']}:{row['line']}  {row['test']}  "
              f"{detail}{note}")
        if args.update and not row["status"].startswith(("waived:", "equivalent:")):
            row["status"] = outcome
    if args.update:
        write_table(rows)
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} are allowed")
        bad += 1
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"{len(selected)} mutants run: {summary}")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append drawn mutants to the table")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True, help="test that must catch them")
    draw_parser.add_argument("--files", nargs="*", help="RTL files, default rtl/ctc_UNIT*.v")
    draw_parser.add_argument("--control-half", action="store_true",
                             help="draw half of the lines from control logic")
    run_parser = commands.add_parser("run", help="run the rows of joined units")
    run_parser.add_argument("--only", default="", help="ids to run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                            help="runs at once when make gives no job server")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--record", action="store_true",
                            help="write the seconds of the mutants into the seconds table")
    run_parser.add_argument("--timeout", type=int, default=900, help="seconds per mutant")
    run_parser.add_argument("--update", action="store_true",
                            help="write the outcomes into the status column")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
