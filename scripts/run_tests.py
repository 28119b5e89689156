#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the test list and summarize
# =============================================================================
"""Run the tests of dv/tests.list and of every dv/*/tests.list and
dv/unit/*/tests.list in parallel, and report each one.

A test passes only when its command exits 0 and its log holds a line that
starts with TEST PASSED and none with TEST FAILED. A crash, a time-out or a
missing tool is therefore a failure.
"""

import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
START_LINE = "TEST STARTED"
KNOWN_ISSUE = "known-issue:"


class Test:
    def __init__(self, name, command, known_issue):
        self.name = name
        self.command = command
        self.known_issue = known_issue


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


def run_test(test, build_dir, rtl_dir, timeout):
    """Run one test; returns (outcome, detail, seconds, log text).

    outcome is pass, fail, timeout or nobuild (failed before the testbench
    printed its start line).
    """
    shutil.rmtree(build_dir, ignore_errors=True)
    os.makedirs(build_dir)
    env = dict(os.environ)
    env["TEST_NAME"] = test.name
    env["TEST_BUILD"] = build_dir
    env["RTL_DIR"] = rtl_dir
    env.pop("MAKEFLAGS", None)
    env.pop("MFLAGS", None)
    log_path = os.path.join(build_dir, "log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            process = subprocess.run(
                test.command, shell=True, cwd=ROOT, env=env, stdout=log,
                stderr=subprocess.STDOUT, timeout=timeout, start_new_session=True)
            code = process.returncode
        except subprocess.TimeoutExpired:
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="names of the tests to run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build", default=os.path.join("build", "test"))
    args = parser.parse_args()

    tests = read_list(list_files(args.list))
    if args.only:
        wanted = args.only.split()
        missing = [name for name in wanted if name not in {t.name for t in tests}]
        if missing:
            sys.exit(f"run_tests: no test named {' '.join(missing)}")
        tests = [t for t in tests if t.name in wanted]
    if not tests:
        sys.exit("run_tests: no tests to run")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run_test, t, os.path.join(args.build, t.name), "rtl", args.timeout): t
            for t in tests
        }
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            outcome, detail, seconds, _ = future.result()
            results[test.name] = (outcome, detail)
            log = os.path.join(args.build, test.name, "log")
            if outcome == "pass":
                note = f"  (listed as known issue: {test.known_issue})" if test.known_issue else ""
                print(f"PASS  {test.name:32s} {seconds:7.1f} s{note}", flush=True)
            else:
                print(f"FAIL  {test.name:32s} {seconds:7.1f} s  {outcome}: {detail}  log {log}",
                      flush=True)

    passed = [t for t in tests if results[t.name][0] == "pass"]
    known = [t for t in tests if results[t.name][0] != "pass" and t.known_issue]
    failed = [t for t in tests if results[t.name][0] != "pass" and not t.known_issue]
    for test in known:
        print(f"known issue, failing: {test.name}: {test.known_issue}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
