#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run the proofs and print one line each
# =============================================================================
"""Run every proof task of the .sby files given on the command line.

A proof counts only when the prover reports PASS. A failure, an undecided
induction, a time-out, an error or a missing status line fails the run,
unless the task is listed in its .sby file as a known issue with a reason
("# known-issue TASK: reason"). A listed task that fails is printed as a
known issue and does not fail the run.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys

STATUS = re.compile(r"DONE \((\w+), rc=(\d+)\)")
TASKS = re.compile(r"^\[tasks\]\s*$")
SECTION = re.compile(r"^\[\w+\]\s*$")
MODE = re.compile(r"^(?:(\w+):\s*)?mode\s+(\w+)")
DEPTH = re.compile(r"^(?:(\w+):\s*)?depth\s+(\d+)")
KNOWN = re.compile(r"^#\s*known-issue\s+(\w+):\s*(\S.*)$")
ENGINE_PASS = re.compile(r"summary: engine_\d+ \(([^)]*)\) returned pass(?: for (\w+))?")


def read_tasks(path):
    tasks = []
    mode = {}
    depth = {}
    section = None
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if SECTION.match(text):
                section = text
                continue
            if section == "[tasks]":
                tasks.append(text.split()[0])
            elif section == "[options]":
                found = MODE.match(text)
                if found:
                    mode[found.group(1)] = found.group(2)
                found = DEPTH.match(text)
                if found:
                    depth[found.group(1)] = int(found.group(2))
    return tasks or [None], mode, depth


def read_known(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            found = KNOWN.match(line.strip())
            if found:
                known[found.group(1)] = found.group(2).strip()
    return known


def describe(task, mode, depth, output):
    """Name the engine that closed a passed task, as the prover reports it."""
    kind = mode.get(task, mode.get(None))
    steps = depth.get(task, depth.get(None))
    passed = ENGINE_PASS.findall(output)
    engines = [engine for engine, _ in passed]
    cases = [case for _, case in passed]
    if kind != "prove":
        return "bounded, depth %d, no counterexample" % steps
    if any(engine.split()[:2] == ["abc", "pdr"] for engine in engines):
        return "proved by PDR"
    if "induction" in cases:
        return "proved (induction k=%d)" % steps
    return None


def run_task(sby, sby_path, work, task, timeout):
    name = os.path.splitext(os.path.basename(sby_path))[0]
    command = [sby, "-f", sby_path]
    if task:
        command.append(task)
    label = name + (":" + task if task else "")
    try:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)
    except OSError as error:
        return label, "ERROR", str(error)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # An interrupt lets the prover stop its solvers, which run in
        # process groups of their own
        os.killpg(process.pid, signal.SIGINT)
        try:
            output, _ = process.communicate(timeout=20)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
        return label, "TIMEOUT", output or ""
    found = STATUS.findall(output)
    status = found[-1][0] if found else "NO STATUS"
    return label, status, output


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=540)
    parser.add_argument("--jobs", type=int, default=4, help="tasks run at once")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    if shutil.which(args.sby) is None:
        print("FAIL  prover '%s' not found" % args.sby)
        return 1

    os.makedirs(args.work, exist_ok=True)
    failures = 0
    known_failures = 0
    jobs = []
    for path in args.files:
        source = os.path.abspath(path)
        if not os.path.isfile(source):
            print("FAIL  %s: file not found" % path)
            failures += 1
            continue
        copy = os.path.abspath(os.path.join(args.work, os.path.basename(source)))
        # The file lists in the .sby files are relative to dv/formal
        with open(source) as handle:
            text = handle.read()
        base = os.path.dirname(source)
        lines = []
        in_files = False
        for line in text.splitlines():
            stripped = line.strip()
            if SECTION.match(stripped):
                in_files = stripped == "[files]"
            elif in_files and stripped and not stripped.startswith("#"):
                line = os.path.normpath(os.path.join(base, stripped))
            lines.append(line)
        with open(copy, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        tasks, mode, depth = read_tasks(source)
        known = read_known(source)
        for task in tasks:
            jobs.append((copy, task, mode, depth, known))

    # Tasks run side by side and report in list order
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, args.sby, copy, args.work, task, args.timeout)
                   for copy, task, _, _, _ in jobs]
        for (copy, task, mode, depth, known), future in zip(jobs, futures):
            label, status, output = future.result()
            log = os.path.join(args.work, label.replace(":", "_") + ".log")
            with open(log, "w") as handle:
                handle.write(output)
            result = describe(task, mode, depth, output) if status == "PASS" else None
            if status == "PASS" and result is None:
                status = "PASS WITHOUT ENGINE LINE"
            if status == "PASS":
                print("PASS  %-24s %s" % (label, result))
            elif task in known:
                known_failures += 1
                print("KNOWN %-24s %s, listed as known issue: %s (log %s)" % (
                    label, status, known[task], log))
            else:
                failures += 1
                print("FAIL  %-24s %s (log %s)" % (label, status, log))
    total = sum(len(read_tasks(os.path.abspath(p))[0]) for p in args.files if os.path.isfile(p))
    if failures:
        print("formal: %d of %d proofs failed" % (failures, total))
    elif known_failures:
        print("formal: %d of %d proofs failed, all listed as known issues" % (known_failures, total))
    else:
        print("formal: all proofs passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
