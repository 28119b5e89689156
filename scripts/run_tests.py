#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the test list and summarize
# =============================================================================
"""Run the tests of dv/tests.list and of every dv/*/tests.list and
dv/unit/*/tests.list in parallel, longest first, and report each one.

A test passes only when its command exits 0 and its log holds a line that
starts with TEST PASSED and none with TEST FAILED. A crash, a time-out or a
missing tool is therefore a failure.
"""

import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jobs  # noqa: E402

ROOT = jobs.ROOT
PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
START_LINE = "TEST STARTED"
KNOWN_ISSUE = "known-issue:"
RUN_WORDS = re.compile(r"\s(SEED|PLUSARGS)=(\"[^\"]*\"|\S+)")


class Test:
    def __init__(self, name, command, known_issue):
        self.name = name
        self.command = command
        self.known_issue = known_issue
        # Tests that differ only in seed and plusargs share one build
        self.configuration = RUN_WORDS.sub("", command)


def list_files(main_list):
    base = os.path.dirname(main_list)
    extra = sorted(glob.glob(os.path.join(base, "*", "tests.list")))
    extra += sorted(glob.glob(os.path.join(base, "unit", "*", "tests.list")))
    return [main_list] + [path for path in extra if path != main_list]


def read_list(paths):
    tests = []
    names = set()
    for path in paths:
        tests += read_one(path, names)
    return tests


def read_one(path, names):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            known_issue = None
            if KNOWN_ISSUE in line:
                line, known_issue = line.split(KNOWN_ISSUE, 1)
                known_issue = known_issue.strip()
                if not known_issue:
                    sys.exit(f"{path}:{number}: known-issue without a reason")
            fields = line.split(None, 1)
            if len(fields) != 2:
                sys.exit(f"{path}:{number}: expected a name and a command")
            name, command = fields[0], fields[1].strip()
            if name in names:
                sys.exit(f"{path}:{number}: test {name} listed twice")
            names.add(name)
            if " " not in command:
                command = f"make --no-print-directory {command}"
            tests.append(Test(name, command, known_issue))
    return tests


def run_test(test, build_dir, rtl_dir, timeout, cache=None):
    """Run one test; returns (outcome, detail, seconds, log text).

    outcome is pass, fail, timeout or nobuild (failed before the testbench
    printed its start line). Builds of the simulator are kept in cache and
    reused by every later test of the same configuration.
    """
    shutil.rmtree(build_dir, ignore_errors=True)
    os.makedirs(build_dir)
    env = dict(os.environ)
    env["TEST_NAME"] = test.name
    env["TEST_BUILD"] = build_dir
    env["RTL_DIR"] = rtl_dir
    env.pop("SIM_CACHE", None)
    if cache:
        env["SIM_CACHE"] = os.path.abspath(cache)
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    log_path = os.path.join(build_dir, "log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            test.command, shell=True, cwd=ROOT, env=env, stdout=log,
            stderr=subprocess.STDOUT, process_group=0)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs below make and the shell, in the process
            # group of the test, so the whole group is stopped to free its
            # slot. A group, not a session, keeps the test in the scheduling
            # group of CI, where it shares the cores with the other parts.
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    lines = text.splitlines()
    passed_line = any(line.startswith(PASS_LINE) for line in lines)
    failed_line = any(FAIL_LINE in line for line in lines)
    started = any(line.startswith(START_LINE) for line in lines)
    if code is None:
        return "timeout", f"no end after {timeout} s", seconds, text
    if code == 0 and passed_line and not failed_line:
        return "pass", "", seconds, text
    if not started:
        detail = f"exit {code}, testbench never started"
        return "nobuild", detail, seconds, text
    if code == 0 and not passed_line:
        detail = "exit 0 but no pass line"
    else:
        detail = f"exit {code}"
    return "fail", detail, seconds, text


# -----------------------------------------------------------------------------
# Cover-point bins
# -----------------------------------------------------------------------------
# The top-level testbench prints the bins of the test plan that it missed,
# and the scan-monitor bins with their counts. A bin counts as hit when one
# passing test hit it.
BINS_MISSED = re.compile(r"^BINS (?:(?:stream|r3) )?missed (\d+) of (\d+):(.*)$")
SCAN_LINE = re.compile(r"^COVERAGE scan=\S+((?: \w+=\d+)+)$")


def log_bins(text):
    """Missed bins and size of each group that one log printed."""
    groups = {}
    sizes = {}
    for line in text.splitlines():
        match = BINS_MISSED.match(line)
        if match:
            names = set(match.group(3).split())
            if len(names) != int(match.group(1)):
                sys.exit(f"run_tests: unparsed bins line {line[:60]!r}")
            group = line.split(" missed")[0]
            groups[group] = names
            sizes[group] = int(match.group(2))
        match = SCAN_LINE.match(line)
        if match:
            counts = dict(word.split("=") for word in match.group(1).split())
            groups["scan"] = {name for name, count in counts.items() if count == "0"}
            sizes["scan"] = len(counts)
    return groups, sizes


class CoverBins:
    """Bins missed by the passing logs, and by those with the known-issue logs.

    A group's bin is missed when every log that printed the group missed it,
    so a group printed only by some tests is judged by those alone. Each log
    is read once, and the known-issue logs count towards the second set only.
    """

    def __init__(self, passing, known):
        sizes = {}
        missed = {}
        missed_all = {}
        self.group_of = {}
        for text, is_passing in [(text, True) for text in passing] + [(text, False) for text in known]:
            groups, log_sizes = log_bins(text)
            for group, names in groups.items():
                if is_passing:
                    sizes[group] = log_sizes[group]
                    missed[group] = names if group not in missed else missed[group] & names
                missed_all[group] = names if group not in missed_all else missed_all[group] & names
                for name in names:
                    self.group_of[name] = group
        self.total = sum(sizes.values())
        self.passing_groups = set(sizes)
        self.missed = sorted(set().union(*missed.values()))
        self.missed_all = sorted(set().union(*missed_all.values()))

    def hit_by_passing(self, name):
        """A bin that a passing test printed its group without missing."""
        return self.group_of.get(name) in self.passing_groups and name not in self.missed


def read_bins_known(path):
    listed = {}
    with open(path) as handle:
        for line in handle:
            words = line.split(None, 2)
            if words and not words[0].startswith("#"):
                if len(words) < 3:
                    sys.exit(f"run_tests: unparsed line of {path} {line[:60]!r}")
                listed[words[0]] = words[1]
    return listed


def judge_bins(passing, known, known_path):
    """Print the bins and return the names that fail the list.

    An entry of the known-bins file covers a bin that no test reached. Once
    any test reaches its bin the entry is stale, and it fails the list
    until it is removed, so that a waiver cannot outlive its cause.
    """
    bins = CoverBins(passing, known)
    if bins.total == 0:
        sys.exit("run_tests: no test printed its cover-point bins")
    print(f"cover-point bins: {bins.total - len(bins.missed)} of {bins.total} hit by the passing tests"
          + (f", missed: {' '.join(bins.missed)}" if bins.missed else ""))
    # A bin that only failing tests listed as known issues hit is reported
    # with them and does not fail the list; a bin that no test hit does
    known_bins = sorted(set(bins.missed) - set(bins.missed_all))
    if known_bins:
        print(f"cover-point bins hit only by tests listed as known issues: {' '.join(known_bins)}")
    listed = read_bins_known(known_path)
    for name in bins.missed_all:
        if name in listed:
            print(f"cover-point bin missed, listed as known issue: {name}: {listed[name]}")
    failing = [name for name in bins.missed_all if name not in listed]
    for name, label in sorted(listed.items()):
        if name in bins.missed_all:
            continue
        if bins.hit_by_passing(name):
            reason = "hit by a passing test"
        elif name in bins.group_of:
            reason = "hit by a test listed as a known issue"
        else:
            reason = "named in no test's missed bins"
        print(f"run_tests: stale entry of {known_path}: {name} ({label}) is {reason}")
        failing.append(name)
    return failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="names of the tests to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="tests at once when make gives no job server")
    parser.add_argument("--timeout", type=int, default=5400, help="seconds per test")
    parser.add_argument("--build", default=os.path.join("build", "test"))
    parser.add_argument("--cache", help="simulator builds, default BUILD/sim-cache")
    parser.add_argument("--record", action="store_true",
                        help="write the seconds of the tests run into the seconds table")
    args = parser.parse_args()
    cache = args.cache or os.path.join(args.build, "sim-cache")

    tests = read_list(list_files(args.list))
    if args.only:
        wanted = args.only.split()
        missing = [name for name in wanted if name not in {t.name for t in tests}]
        if missing:
            sys.exit(f"run_tests: no test named {' '.join(missing)}")
        tests = [t for t in tests if t.name in wanted]
    if not tests:
        sys.exit("run_tests: no tests to run")

    # Longest first
    table = jobs.read_seconds("test")
    tests = jobs.longest_first(tests, lambda test: table.get(test.name))
    slots = jobs.Slots(args.jobs)
    print(f"run_tests: {len(tests)} tests on {slots.describe()}", flush=True)
    start = time.monotonic()

    def work(test):
        return run_test(test, os.path.join(args.build, test.name), "rtl", args.timeout, cache)

    def report(test, result):
        outcome, detail, seconds, _ = result
        log = os.path.join(args.build, test.name, "log")
        if outcome == "pass":
            note = f"  (listed as known issue: {test.known_issue})" if test.known_issue else ""
            print(f"PASS  {test.name:32s} {seconds:7.1f} s{note}", flush=True)
        else:
            print(f"FAIL  {test.name:32s} {seconds:7.1f} s  {outcome}: {detail}  log {log}",
                  flush=True)

    group = jobs.shared_builds(tests, lambda test: test.configuration,
                               lambda test: table.get(test.name))
    outcomes = jobs.run_all(tests, work, lambda test: 1, report, slots, group)
    results = {test.name: result[:2] for test, result in zip(tests, outcomes)}
    if args.record:
        jobs.record_seconds("test", {test.name: result[2] for test, result in zip(tests, outcomes)},
                            complete=not args.only)

    passed = [t for t in tests if results[t.name][0] == "pass"]
    known = [t for t in tests if results[t.name][0] != "pass" and t.known_issue]
    failed = [t for t in tests if results[t.name][0] != "pass" and not t.known_issue]
    for test in known:
        print(f"known issue, failing: {test.name}: {test.known_issue}")
    print(f"run_tests: {time.monotonic() - start:.0f} s wall")
    print(f"{len(passed)} passed, {len(failed)} failed")

    # Bins over the whole list only
    bins_missed = []
    if not args.only:
        logs = [outcome[3] for outcome in outcomes if outcome[0] == "pass"]
        known_logs = [outcome[3] for test, outcome in zip(tests, outcomes)
                      if outcome[0] != "pass" and test.known_issue and outcome[3]]
        bins_known = os.path.join(os.path.dirname(args.list), "bins_known.txt")
        bins_missed = judge_bins(logs, known_logs, bins_known)
    return 1 if failed or bins_missed else 0


if __name__ == "__main__":
    sys.exit(main())
