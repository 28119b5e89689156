#!/usr/bin/env python3
# =============================================================================
# gls_report.py : summary of the netlist simulations
# =============================================================================
"""Write the summary of the gate-level runs and decide.

A run passes only if the simulator ended with 0, its log holds the line
TEST PASSED for its test and no TEST FAILED line. A run that flips copy
bits must also show as many flips landed and repaired as it requested. A
missing or unreadable outcome fails the run. A run named in the known-issue file still fails, and
its reason is printed beside it.
"""

import argparse
import collections
import os
import re
import sys

ERROR_LINE = re.compile(r"^ERROR:\s*(?:\S+:\d+:\s*)?(.*)$")
REQUESTED_LINE = re.compile(r"^RUN (\d+) copy flips requested$")
SHOWN_LINES = ("START ", "RESET ", "RUN ", "SUMMARY ")


def read_word(path):
    try:
        with open(path) as handle:
            return handle.read().strip()
    except OSError:
        return None


def read_known(path):
    known = {}
    if not path:
        return known
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def judge(run_dir, test):
    problems = []
    rc = read_word(os.path.join(run_dir, "rc"))
    seconds = read_word(os.path.join(run_dir, "seconds"))
    try:
        with open(os.path.join(run_dir, "sim.log"), errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        lines = None

    if rc is None:
        problems.append("did not run")
    elif rc != "0":
        problems.append(f"the simulator ended with {rc}")
    if lines is None:
        problems.append("no log")
        lines = []
    if f"TEST PASSED {test}" not in lines:
        problems.append(f"no TEST PASSED {test} line")
    if any(line.startswith("TEST FAILED") for line in lines):
        problems.append("TEST FAILED in the log")

    errors = collections.Counter()
    for line in lines:
        match = ERROR_LINE.match(line)
        if match:
            errors[match.group(1)] += 1
    shown = [line for line in lines if line.startswith(SHOWN_LINES)]
    flips = sum(1 for line in lines if line.startswith("FLIP "))
    requested = [int(match.group(1)) for match in map(REQUESTED_LINE.match, lines) if match]
    if flips:
        shown.append(f"FLIP {flips} copy bits flipped, each seen to flip and to be repaired")
    if flips and not requested:
        problems.append("copy flips without a count of those requested")
    for count in requested:
        if count != flips:
            problems.append(f"{count} copy flips requested, {flips} seen to flip and to be repaired")
    return problems, errors, shown, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder with one folder per run")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--known", help="known issues, a run name and a reason per line")
    parser.add_argument("--out", required=True)
    parser.add_argument("runs", nargs="+", help="NAME=TEST")
    args = parser.parse_args()

    known = read_known(args.known)
    lines = [f"Gate-level simulation of {args.netlist}", ""]
    lines.append(f"  {'run':<12} {'test':<16} {'seconds':>8}  result")
    details = []
    failed = []
    for word in args.runs:
        name, _, test = word.partition("=")
        problems, errors, shown, seconds = judge(os.path.join(args.dir, name), test or name)
        result = "PASS" if not problems else "FAIL"
        if problems and name in known:
            result += " (known issue)"
        lines.append(f"  {name:<12} {test:<16} {seconds or '-':>8}  {result}")
        details.append(f"{name}:")
        details.extend(f"  {line}" for line in shown)
        for message, count in errors.most_common(8):
            details.append(f"  {count} x error: {message}")
        if len(errors) > 8:
            details.append(f"  {len(errors) - 8} further distinct errors, see {name}/sim.log")
        if problems:
            failed.append(name)
            details.extend(f"  failed: {problem}" for problem in problems)
            if name in known:
                details.append(f"  known issue: {known[name]}")

    lines.append("")
    lines.extend(details)
    lines.append("")
    lines.append("Result: PASS" if not failed else f"Result: FAIL ({', '.join(failed)})")
    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
