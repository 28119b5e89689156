#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run the proofs and print one line each
# =============================================================================
"""Run every proof task of the .sby files given on the command line.

A proof counts only when the prover reports PASS. A failure, an undecided
induction, a time-out, an error or a missing status line fails the run.

An open proof is listed in its .sby file as a known issue with a bounded
depth and a reason ("# known-issue TASK depth N: reason"). It is not tried
as a proof. It runs as a bounded check of N cycles and is printed as open,
never as passed, and does not fail the run. A counterexample, an error or a
time-out of that bounded check fails the run.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import jobs as slots_of_make  # noqa: E402

STATUS = re.compile(r"DONE \((\w+), rc=(\d+)\)")
SECTION = re.compile(r"^\[\w+\]\s*$")
MODE = re.compile(r"^(?:(\w+):\s*)?mode\s+(\w+)")
DEPTH = re.compile(r"^(?:(\w+):\s*)?depth\s+(\d+)")
TIMEOUT = re.compile(r"^(?:(\w+):\s*)?timeout\s+(\d+)")
ENGINE = re.compile(r"^(?:(\w+):\s*)?(\S.*)$")
KNOWN = re.compile(r"^#\s*known-issue\s+(\w+)\s+depth\s+(\d+):\s*(\S.*)$")
KNOWN_ANY = re.compile(r"^#\s*known-issue\b")
ENGINE_PASS = re.compile(r"summary: engine_\d+ \(([^)]*)\) returned pass(?: for (\w+))?", re.IGNORECASE)


# -----------------------------------------------------------------------------
# Proof files
# -----------------------------------------------------------------------------
class ProofFile:
    def __init__(self, path):
        self.path = os.path.abspath(path)
        self.name = os.path.splitext(os.path.basename(path))[0]
        self.tasks = []
        self.mode = {}
        self.depth = {}
        self.timeout = {}
        self.engines = {}
        self.known = {}
        self.errors = []
        section = None
        with open(self.path) as handle:
            self.text = handle.read()
        for line in self.text.splitlines():
            text = line.strip()
            if KNOWN_ANY.match(text):
                found = KNOWN.match(text)
                if found:
                    self.known[found.group(1)] = (int(found.group(2)), found.group(3).strip())
                else:
                    self.errors.append("known-issue line without 'TASK depth N: reason': %s" % text)
                continue
            if not text or text.startswith("#"):
                continue
            if SECTION.match(text):
                section = text
                continue
            if section == "[tasks]":
                self.tasks.append(text.split()[0])
            elif section == "[options]":
                found = MODE.match(text)
                if found:
                    self.mode[found.group(1)] = found.group(2)
                found = DEPTH.match(text)
                if found:
                    self.depth[found.group(1)] = int(found.group(2))
                found = TIMEOUT.match(text)
                if found:
                    self.timeout[found.group(1)] = int(found.group(2))
            elif section == "[engines]":
                found = ENGINE.match(text)
                self.engines.setdefault(found.group(1), []).append(found.group(2))
        self.tasks = self.tasks or [None]
        for task in self.known:
            if task not in self.tasks:
                self.errors.append("known-issue task '%s' is not a task of the file" % task)

    def option(self, table, task):
        return table.get(task, table.get(None))

    def label(self, task):
        return self.name + (":" + task if task else "")

    def bounded_options(self):
        lines = []
        for task, (depth, _) in sorted(self.known.items()):
            lines.append("%s: mode bmc" % task)
            lines.append("%s: depth %d" % (task, depth))
        return lines

    def write_copy(self, work):
        """Copy the file into the work folder with absolute file paths and
        every known-issue task turned into a bounded check."""
        base = os.path.dirname(self.path)
        lines = []
        section = None
        for line in self.text.splitlines():
            stripped = line.strip()
            if SECTION.match(stripped):
                # A later option line overrides an earlier one, so the
                # bounded checks go at the end of the options
                if section == "[options]":
                    lines.extend(self.bounded_options())
                section = stripped
            elif section == "[files]" and stripped and not stripped.startswith("#"):
                line = os.path.normpath(os.path.join(base, stripped))
            lines.append(line)
        if section == "[options]":
            lines.extend(self.bounded_options())
        copy = os.path.join(os.path.abspath(work), os.path.basename(self.path))
        with open(copy, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return copy


def describe(proof, task, output):
    """Name the engine that decided a passed task, as the prover reports it."""
    passed = ENGINE_PASS.findall(output)
    engines = [engine for engine, _ in passed]
    cases = [case for _, case in passed]
    if task in proof.known:
        return "bounded, depth %d, no counterexample" % proof.known[task][0]
    if proof.option(proof.mode, task) != "prove":
        return "bounded, depth %d, no counterexample" % proof.option(proof.depth, task)
    if any(engine.split()[:2] == ["abc", "pdr"] for engine in engines):
        return "proved by PDR"
    if "induction" in cases:
        engine = engines[cases.index("induction")]
        return "proved by induction, k=%d, %s" % (proof.option(proof.depth, task), engine)
    return None


# -----------------------------------------------------------------------------
# Tasks
# -----------------------------------------------------------------------------
def run_task(sby, copy, work, label, task, timeout):
    # Each task gets a folder and status database of its own, so that tasks
    # of one file never share the database while they run side by side
    folder = os.path.join(work, label.replace(":", "_"))
    command = [sby, "-f", "-d", folder, copy]
    if task:
        command.append(task)
    start = time.monotonic()
    try:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   process_group=0)
    except OSError as error:
        return "ERROR", str(error), 0.0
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
        return "TIMEOUT", output or "", time.monotonic() - start
    found = STATUS.findall(output)
    status = found[-1][0] if found else "NO STATUS"
    return status, output, time.monotonic() - start


def run_all(jobs, workers, run):
    """Run the jobs side by side on the job slots of make, or on workers
    slots without a job server, and yield each with its result in list
    order. A proof runs its base case and its induction at once, so it takes
    two slots, and a bounded check one."""
    def weight(job):
        proof, _, task = job
        return 1 if task in proof.known else 2

    results = slots_of_make.run_all(jobs, run, weight, lambda job, result: None,
                                    slots_of_make.Slots(workers))
    for job, result in zip(jobs, results):
        yield job, result


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=540)
    parser.add_argument("--jobs", type=int, default=4,
                        help="slots when make gives no job server")
    parser.add_argument("--only", default="", help="run only these file:task labels")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    if shutil.which(args.sby) is None:
        print("FAIL  prover '%s' not found" % args.sby)
        return 1

    os.makedirs(args.work, exist_ok=True)
    work = os.path.abspath(args.work)
    only = set(args.only.split())
    failures = 0
    task_failures = 0
    opened = 0
    jobs = []
    for path in args.files:
        if not os.path.isfile(path):
            print("FAIL  %s: file not found" % path)
            failures += 1
            continue
        proof = ProofFile(path)
        for error in proof.errors:
            print("FAIL  %s: %s" % (path, error))
            failures += 1
        copy = proof.write_copy(work)
        for task in proof.tasks:
            if only and proof.label(task) not in only:
                continue
            jobs.append((proof, copy, task))
    total = len(jobs)

    def run(job):
        proof, copy, task = job
        # The prover's own time-out of the task ends it first, so the guard
        # here only catches a prover that fails to stop
        own = proof.option(proof.timeout, task) or 0
        limit = max(args.timeout, own + 120)
        return run_task(args.sby, copy, work, proof.label(task), task, limit)

    start = time.monotonic()
    for (proof, copy, task), (status, output, seconds) in run_all(jobs, args.jobs, run):
        label = proof.label(task)
        log = os.path.join(work, label.replace(":", "_") + ".log")
        with open(log, "w") as handle:
            handle.write(output)
        result = describe(proof, task, output) if status == "PASS" else None
        if status == "PASS" and result is None:
            status = "PASS WITHOUT ENGINE LINE"
        engines = ", ".join(proof.option(proof.engines, task) or ["no engine"])
        if task in proof.known and status == "PASS":
            opened += 1
            print("OPEN  %-16s %5.0f s  proof open, %s (%s), listed as known issue: %s" % (
                label, seconds, result, engines, proof.known[task][1]))
        elif status == "PASS":
            print("PASS  %-16s %5.0f s  %s" % (label, seconds, result))
        else:
            failures += 1
            task_failures += 1
            kind = "bounded check " if task in proof.known else ""
            print("FAIL  %-16s %5.0f s  %s%s (%s, log %s)" % (
                label, seconds, kind, status, engines, log))
    wall = time.monotonic() - start
    proved = total - opened - task_failures
    if failures:
        print("formal: %d of %d tasks failed, %d open, %d other errors, %.0f s" % (
            task_failures, total, opened, failures - task_failures, wall))
    elif opened:
        print("formal: %d of %d proved, %d open and listed as known issues, %.0f s" % (
            proved, total, opened, wall))
    else:
        print("formal: all %d proofs passed, %.0f s" % (total, wall))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
