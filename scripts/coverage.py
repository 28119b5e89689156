#!/usr/bin/env python3
# =============================================================================
# coverage.py : run plan and verdict of make coverage
# =============================================================================
"""Plan the coverage builds and runs of the test list, and judge the figures
that the simulator's coverage tool prints against a minimum.

plan     checks the waivers, then writes a make file with one build per
         testbench setting and one run per test.
runs     judges every run as the test runner does and lists the data of
         the passing runs for the merge.
report   reads the tool's totals and cover-point bins and writes the
         summary. It fails when a figure is under the minimum, when a test
         fails that is not a known issue, or when anything it reads is
         missing or not understood.
waivers  checks that every line waiver still stands on its text, and with
         --refresh moves stale line numbers to where the text now is.

--only runs a subset of the list to try the flow. Its figures are not the
measured coverage and are not judged against the minimum.
"""

import argparse
import hashlib
import os
import re
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flist  # noqa: E402
import run_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM_KEYS = ("F", "TOP_TB", "SEED", "DEFINES", "PARAMS", "PLUSARGS", "RANDOM_INIT")
RTL_PREFIX = "rtl/"
RTL_SUFFIX = ".v"
GATED_TYPES = ("line", "branch")

# The coverage build runs the top-level testbench at about 2,300 cycles a
# second at 4 boards and 1,100 at 16.
LEFT_OUT = {
    "model_selfcheck": "checks the reference model alone and holds no RTL",
    "zero_loss": "runs 8.1 M cycles at 16 boards, about two hours in the coverage build",
    "hist_swap": "runs 9.6 M cycles, about 70 minutes in the coverage build",
    "bcr_place": "runs 5.3 M cycles, about 40 minutes in the coverage build",
    "phase_scan": "runs 2.9 M cycles, about 20 minutes in the coverage build",
    "drift_target": "runs about 2 M cycles at 16 boards, about 30 minutes in the coverage build",
    "drift_target_off": "runs about 2 M cycles at 16 boards, about 30 minutes in the coverage build",
    "drift_phase_scan": "runs about 3.7 M cycles, about 27 minutes in the coverage build",
    "drift_random": "runs 142 s in the simulator, about 24 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_random_seed2": "runs 130 s in the simulator, about 22 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_reset": "runs 98 s in the simulator, about 16 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_commit_meet": "runs 106 s in the simulator, about 18 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_phase_tpdelay": "runs 98 s in the simulator, about 16 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_mask_noise": "runs 88 s in the simulator, about 15 minutes in the coverage build; the drift unit tests reach its lines",
    "drift_gap_late": "runs 80 s in the simulator, about 13 minutes in the coverage build; the drift unit tests reach its lines",
    "smoke_random_start": "starts from a random state, which the coverage build cannot "
                          "set for one module, and smoke runs the same test from reset",
    "random_main_random_start": "starts from a random state, which the coverage build "
                                "cannot set for one module, and random_main runs the same "
                                "test from reset",
    "reset_traffic_random_start": "starts from a random state, which the coverage build "
                                  "cannot set for one module, and reset_traffic runs the "
                                  "same test from reset",
}


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
class Waiver:
    def __init__(self, number, name, first, last, text, end_text, reason):
        self.number = number
        self.name = name
        self.first = first
        self.last = last
        self.text = text
        self.end_text = end_text
        self.reason = reason

    def where(self):
        if self.first is None:
            return self.name
        return f"{self.name}:{lines_text(self.first, self.last)}"


def lines_text(first, last):
    return f"{first}" if first == last else f"{first}-{last}"


WAIVER_LINE = re.compile(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?)?$')


def read_waivers(path):
    """Waivers of a Verilator configuration file of coverage_off lines.

    Each waiver follows a block of comment lines that gives its reason, and
    a waiver on lines has one comment 'text: FIRST' or 'text: FIRST ... LAST'
    with the text of its first and last line.
    """
    waivers = []
    comments = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                comments = []
                continue
            if line.startswith("//"):
                comments.append(line[2:].strip())
                continue
            if line == "`verilator_config":
                continue
            match = WAIVER_LINE.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line {line[:60]!r}")
            name, first, last = match.groups()
            text = [c[len("text:"):].strip() for c in comments if c.startswith("text:")]
            reason = " ".join(c for c in comments if not c.startswith("text:"))
            if not reason:
                sys.exit(f"{path}:{number}: waiver without a reason")
            if first is None:
                waivers.append(Waiver(number, name, None, None, "", "", reason))
                comments = []
                continue
            if len(text) != 1:
                sys.exit(f"{path}:{number}: a waiver on lines needs one 'text:' comment")
            start_text, _, end_text = text[0].partition(" ... ")
            first = int(first)
            last = int(last or first)
            if last < first:
                sys.exit(f"{path}:{number}: lines {first}-{last} run backwards")
            waivers.append(Waiver(number, name, first, last, start_text.strip(),
                                  end_text.strip(), reason))
            comments = []
    return waivers


def locate(waiver):
    """Lines of a waiver's text, as (first, last), or an error text."""
    path = os.path.join(ROOT, waiver.name)
    if not os.path.isfile(path):
        return None, "no such file"
    lines = open(path, errors="replace").read().splitlines()
    starts = [index for index, line in enumerate(lines) if waiver.text in line]
    if len(starts) != 1:
        return None, f"'{waiver.text}' is on {len(starts)} lines, not one"
    start = starts[0]
    end = start + (waiver.last - waiver.first)
    if waiver.end_text:
        ends = [index for index in range(start, len(lines)) if waiver.end_text in lines[index]]
        if not ends:
            return None, f"no '{waiver.end_text}' after '{waiver.text}'"
        end = ends[0]
    return (start + 1, end + 1), ""


def check_waivers(path):
    """Problems of the waiver file, and the stale waivers with their new lines."""
    problems = []
    moves = []
    for waiver in read_waivers(path):
        if waiver.first is None:
            continue
        found, error = locate(waiver)
        if error:
            problems.append(f"{path}:{waiver.number}: {waiver.where()}: {error}")
        elif found != (waiver.first, waiver.last):
            moves.append((waiver, found))
            problems.append(f"{path}:{waiver.number}: {waiver.where()} is stale, "
                            f"the text now stands on {lines_text(*found)}")
    return problems, moves


def waivers(args):
    problems, moves = check_waivers(args.waivers)
    if args.refresh and moves:
        lines = open(args.waivers).read().splitlines(keepends=True)
        for waiver, (first, last) in moves:
            span = lines_text(first, last)
            lines[waiver.number - 1] = re.sub(r"-lines\s+\d+(\s*-\s*\d+)?", f"-lines {span}",
                                              lines[waiver.number - 1])
            print(f"coverage: {waiver.where()} moved to {span}")
        with open(args.waivers, "w") as handle:
            handle.write("".join(lines))
        problems, moves = check_waivers(args.waivers)
    for problem in problems:
        print(f"coverage: {problem}")
    if not problems:
        print(f"coverage: {args.waivers} stands on its text")
    return 1 if problems else 0


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
class Run:
    def __init__(self, test, settings):
        self.name = test.name
        self.known_issue = test.known_issue
        self.settings = settings
        key = "|".join(settings.get(k, "") for k in ("F", "TOP_TB", "DEFINES", "PARAMS"))
        digest = hashlib.sha1(key.encode()).hexdigest()[:8]
        self.build = f"{settings['TOP_TB']}_{digest}"


def sim_settings(command):
    """Make variables of a 'make sim' command, or None."""
    words = shlex.split(command)
    if not words or words[0] != "make" or "sim" not in words[1:]:
        return None
    settings = {}
    for word in words[1:]:
        if "=" in word:
            key, value = word.split("=", 1)
            settings[key] = value
        elif word not in ("sim", "--no-print-directory"):
            return None
    if not settings.get("F") or not settings.get("TOP_TB"):
        return None
    if set(settings) - set(SIM_KEYS):
        return None
    return settings


def read_durations(path):
    durations = {}
    if os.path.isfile(path):
        for line in open(path):
            name, _, seconds = line.partition(" ")
            try:
                durations[name] = float(seconds)
            except ValueError:
                continue
    return durations


def run_seconds(folder):
    """Wall time of a run, from its start mark to its exit code."""
    start = os.path.join(folder, "build")
    end = os.path.join(folder, "rc")
    if os.path.isfile(start) and os.path.isfile(end):
        return os.path.getmtime(end) - os.path.getmtime(start)
    return 0.0


def make_words(value):
    if "," in value or "$" in value:
        raise ValueError(f"value {value!r} cannot be passed to a make function")
    return value


def plan(args):
    problems, _ = check_waivers(args.waivers)
    if problems:
        for problem in problems:
            print(f"coverage: {problem}")
        sys.exit("coverage: refresh the waivers with 'scripts/coverage.py waivers --refresh'")

    tests = run_tests.read_list(run_tests.list_files(args.list))
    names = {test.name for test in tests}
    unknown = sorted(set(LEFT_OUT) - names)
    if unknown:
        sys.exit(f"coverage: the plan leaves out unknown tests: {' '.join(unknown)}")
    only = set(args.only.split())
    if only - names:
        sys.exit(f"coverage: --only names unknown tests: {' '.join(sorted(only - names))}")

    runs = []
    unsupported = []
    for test in tests:
        if test.name in LEFT_OUT or (only and test.name not in only):
            continue
        settings = sim_settings(test.command)
        if settings is None or settings.get("RANDOM_INIT"):
            unsupported.append(test.name)
            continue
        runs.append(Run(test, settings))

    out = args.out
    quick = set(args.quick.split())
    builds = {}
    for run in runs:
        builds.setdefault(run.build, run.settings)

    lines = ["# Generated by scripts/coverage.py plan; do not edit", "",
             "include tools/tools.mk", "", ".PHONY: all FORCE", "FORCE:", ""]
    stamps = [f"{out}/runs/{run.name}/done" for run in runs]
    stamp_build = {f"{out}/runs/{run.name}/done": run.build for run in runs}
    stamp_name = {f"{out}/runs/{run.name}/done": run.name for run in runs}

    # Longest runs of the last report first, then the top-level runs
    durations = read_durations(os.path.join(out, "durations.txt"))
    stamps.sort(key=lambda stamp: (-durations.get(stamp_name[stamp], 0.0),
                                   not stamp_build[stamp].startswith("tb_ctc")))
    lines.append("all: " + " ".join(stamps))
    lines.append("")

    for name in sorted(builds):
        settings = builds[name]
        folder = f"{out}/builds/{name}"
        os.makedirs(folder, exist_ok=True)
        words = []
        flist.expand(settings["F"], "rtl", words, set())
        with open(os.path.join(folder, "files.f"), "w") as handle:
            handle.write("\n".join(words) + "\n")
        build_args = ",".join([f"{folder}/files.f", settings["TOP_TB"],
                               make_words(settings.get("DEFINES", "")),
                               make_words(settings.get("PARAMS", "")), f"{folder}/obj",
                               "1" if settings["TOP_TB"] in quick else "", args.waivers])
        # A change of compiler flags invalidates the objects and headers
        flags = "$(COV_QUICK_FLAGS)" if settings["TOP_TB"] in quick else "$(COV_COMPILE_FLAGS)"
        lines += [
            f"{folder}/done: FORCE",
            f"\t@rm -f {folder}/rc && echo build {name}",
            f"\t@test \"$$(cat {folder}/flags 2>/dev/null)\" = \"{flags}\" || "
            f"rm -rf {folder}/obj; echo \"{flags}\" > {folder}/flags",
            f"\t@{{ $(call cov_build,{build_args}); }} > {folder}/build.log 2>&1; "
            f"echo $$? > {folder}/rc",
            "\t@touch $@",
            "",
        ]

    for run in runs:
        folder = f"{out}/runs/{run.name}"
        build = f"{out}/builds/{run.build}"
        data = f"{folder}/coverage.dat"
        seed = make_words(run.settings.get("SEED", "1"))
        plusargs = make_words(run.settings.get("PLUSARGS", ""))
        lines += [
            f"{folder}/done: {build}/done",
            f"\t@rm -rf {folder} && mkdir -p {folder} && echo {run.build} > {folder}/build",
            f"\t@if test \"$$(cat {build}/rc)\" = 0; then echo run {run.name}; "
            f"$(call cov_run,{build}/obj,{seed},{plusargs},{data}) > {folder}/log 2>&1; "
            f"echo $$? > {folder}/rc; else echo nobuild > {folder}/rc; fi",
            "\t@touch $@",
            "",
        ]

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "plan.mk"), "w") as handle:
        handle.write("\n".join(lines))
    with open(os.path.join(out, "plan.txt"), "w") as handle:
        if only:
            handle.write(f"subset {len(runs)}\n")
        for run in runs:
            handle.write(f"run {run.name} {run.build}\n")
        for name in unsupported:
            handle.write(f"unsupported {name}\n")
        for name, reason in LEFT_OUT.items():
            handle.write(f"skip {name} {reason}\n")
        for test in tests:
            if test.known_issue:
                handle.write(f"known {test.name} {test.known_issue}\n")
    subset = f", a subset of {len(only)} tests" if only else ""
    print(f"coverage: {len(runs)} runs on {len(builds)} builds, {len(LEFT_OUT)} left out, "
          f"{len(unsupported)} not simulations{subset}")
    return 0


def read_plan(out):
    path = os.path.join(out, "plan.txt")
    if not os.path.isfile(path):
        sys.exit("coverage: no plan, run the plan step first")
    plan_text = {"run": [], "unsupported": [], "skip": {}, "known": {}, "subset": None}
    for line in open(path):
        kind, name, rest = (line.rstrip("\n").split(" ", 2) + [""])[:3]
        if kind in ("run", "unsupported"):
            plan_text[kind].append((name, rest))
        elif kind in ("skip", "known"):
            plan_text[kind][name] = rest
        elif kind == "subset":
            plan_text[kind] = name
        else:
            sys.exit(f"coverage: {path}: unparsed line {line.strip()[:60]!r}")
    return plan_text


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def run_outcome(folder):
    """Outcome of one run, judged as the test runner judges a test."""
    rc_path = os.path.join(folder, "rc")
    if not os.path.isfile(rc_path):
        return "fail", "never ran"
    rc = open(rc_path).read().strip()
    if rc == "nobuild":
        return "nobuild", "the testbench did not build"
    log_path = os.path.join(folder, "log")
    text = open(log_path, errors="replace").read() if os.path.isfile(log_path) else ""
    lines = text.splitlines()
    passed = any(line.startswith(run_tests.PASS_LINE) for line in lines)
    failed = any(run_tests.FAIL_LINE in line for line in lines)
    if rc == "124":
        return "fail", "wall-clock time-out"
    if rc == "0" and passed and not failed:
        if not os.path.isfile(os.path.join(folder, "coverage.dat")):
            return "fail", "passed but wrote no coverage data"
        return "pass", ""
    if not any(line.startswith(run_tests.START_LINE) for line in lines):
        return "fail", f"exit {rc}, testbench never started"
    return "fail", f"exit {rc}" if rc != "0" else "exit 0 but no pass line"


def build_error(folder):
    path = os.path.join(folder, "build.log")
    if not os.path.isfile(path):
        return "no build log"
    errors = [line.strip() for line in open(path, errors="replace") if "%Error" in line
              or "error:" in line]
    return errors[0][:150] if errors else "see build.log"


def judge_runs(args):
    out = args.out
    plan_text = read_plan(out)
    passed = []
    with open(os.path.join(out, "runs.txt"), "w") as handle:
        for name, build in plan_text["run"]:
            folder = os.path.join(out, "runs", name)
            outcome, detail = run_outcome(folder)
            if outcome == "nobuild":
                detail = build_error(os.path.join(out, "builds", build))
            if outcome == "pass":
                passed.append(os.path.join(folder, "coverage.dat"))
            handle.write(f"{outcome} {name} {build} {detail}\n")
    with open(os.path.join(out, "passed.txt"), "w") as handle:
        handle.write("".join(f"{path}\n" for path in passed))
    with open(os.path.join(out, "durations.txt"), "w") as handle:
        for name, _ in plan_text["run"]:
            handle.write(f"{name} {run_seconds(os.path.join(out, 'runs', name)):.0f}\n")
    print(f"coverage: {len(passed)} of {len(plan_text['run'])} runs passed and are merged")
    if not passed:
        sys.exit("coverage: no run passed, nothing to merge")
    return 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
SUMMARY_ROW = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")


def read_section(path, title):
    """Lines of one section of a verilator_coverage report."""
    if not os.path.isfile(path):
        sys.exit(f"coverage: no tool report {path}")
    lines = open(path, errors="replace").read().splitlines()
    if title not in lines:
        sys.exit(f"coverage: {path} has no '{title}' section")
    section = []
    for line in lines[lines.index(title) + 1:]:
        if line and not line.startswith(" "):
            break
        section.append(line)
    return section


def read_totals(path):
    """{type: (percent text, hit, total)} of the tool's coverage summary."""
    totals = {}
    for line in read_section(path, "Coverage Summary:"):
        match = SUMMARY_ROW.match(line)
        if not match:
            sys.exit(f"coverage: {path}: unparsed line {line!r}")
        kind, shown, hit, total = match.groups()
        totals[kind] = (shown, int(hit), int(total))
    return totals


def outside_units(path, modules):
    """Design units of the tool's report that hold line or branch points but
    are no RTL module."""
    outside = []
    name = None
    for line in read_section(path, "Design Unit Coverage Summary:"):
        match = SUMMARY_ROW.match(line)
        if not line.startswith("    "):
            name = line.strip()
        elif not match or name is None:
            sys.exit(f"coverage: {path}: unparsed line {line!r}")
        elif match.group(1) in GATED_TYPES and name.split("__")[0] not in modules:
            outside.append(name)
    return sorted(set(outside))


def read_bins(path):
    """[(name, hit, total)] of the tool's covergroup hierarchy, one per
    covergroup, cover point and bin."""
    section = read_section(path, "Hierarchy Coverage Summary:")
    rows = []
    index = 0
    while index < len(section):
        name = section[index]
        figure = section[index + 1] if index + 1 < len(section) else ""
        match = SUMMARY_ROW.match(figure)
        if not name.startswith("  ") or name.startswith("   ") or not match \
                or match.group(1) != "covergroup":
            sys.exit(f"coverage: {path}: unparsed line {name!r}")
        rows.append((name.strip(), int(match.group(3)), int(match.group(4))))
        index += 2
    return rows


def cover_point_lines(rows):
    """Report lines per cover point: bins hit of bins, and the bins missed."""
    text = []
    points = [row for row in rows if row[0].count(".") == 1]
    for name, hit, total in points:
        missed = [row[0][len(name) + 1:] for row in rows
                  if row[0].startswith(name + ".") and row[0].count(".") == 2 and not row[1]]
        label = name.replace("__vlAnonCG_", "")
        shown = " ".join(missed[:10]) + (" ..." if len(missed) > 10 else "")
        row = f"  {label:32s} {hit:3d} of {total:3d}"
        text.append(row + (f"  missed: {shown}" if missed else ""))
    return text


def build_sources(folder):
    path = os.path.join(folder, "files.f")
    if not os.path.isfile(path):
        return set()
    return {line.strip() for line in open(path) if line.strip().startswith(RTL_PREFIX)}


def report(args):
    out = args.out
    plan_text = read_plan(out)
    subset = plan_text["subset"]
    problems = []
    notes = []

    outcomes = []
    runs_path = os.path.join(out, "runs.txt")
    if not os.path.isfile(runs_path):
        sys.exit("coverage: no run outcomes, run the runs step first")
    for line in open(runs_path):
        outcome, name, build, detail = (line.rstrip("\n").split(" ", 3) + [""])[:4]
        outcomes.append((outcome, name, build, detail))
        if outcome != "pass" and name not in plan_text["known"]:
            problems.append(f"test {name}: {outcome}: {detail}")
    if len(outcomes) != len(plan_text["run"]):
        problems.append("the run outcomes do not match the plan")
    for name, _ in plan_text["unsupported"]:
        problems.append(f"test {name}: not a simulation the coverage build can take")

    measured = set()
    for outcome, _, build, _ in outcomes:
        if outcome == "pass":
            measured |= build_sources(os.path.join(out, "builds", build))
    rtl_files = sorted(RTL_PREFIX + name for name in os.listdir(os.path.join(ROOT, "rtl"))
                       if name.endswith(RTL_SUFFIX))
    unmeasured = [name for name in rtl_files if name not in measured]
    if unmeasured:
        (notes if subset else problems).append(
            "no passing run builds " + " ".join(unmeasured))

    totals = read_totals(os.path.join(out, "report.txt"))
    modules = {name[len(RTL_PREFIX):-len(RTL_SUFFIX)] for name in rtl_files}
    outside = outside_units(os.path.join(out, "report.txt"), modules)
    if outside:
        problems.append("the totals count code outside the RTL: " + " ".join(outside))
    for kind in GATED_TYPES + ("covergroup",):
        missing = kind not in totals or not totals[kind][2]
        if missing and (kind in GATED_TYPES or not subset):
            problems.append(f"the tool counts no {kind} point")
    for kind in GATED_TYPES:
        if kind in totals and float(totals[kind][0]) < args.minimum:
            under = f"{kind} coverage {totals[kind][0]}% is under {args.minimum:g}%"
            (notes if subset else problems).append(under)
    has_bins = "covergroup" in totals and totals["covergroup"][2]
    rows = read_bins(os.path.join(out, "bins.txt")) if has_bins else []

    if problems:
        result = "FAIL"
    elif subset:
        result = f"not judged, a subset of {subset} runs and not the measured figure"
    else:
        result = "PASS"
    text = ["Coverage of the RTL by the test list", ""]
    for kind, label in (("line", "Lines"), ("branch", "Branches")):
        shown, hit, total = totals.get(kind, ("-", 0, 0))
        text.append(f"{label:9s} {hit:6d} of {total:6d}  {shown:>5s}%")
    text.append(f"Minimum   {args.minimum:g}% of each")
    text.append(f"Result    {result}")
    text.append("")
    text.append("The figures are those of the coverage tool's summary of the merged data")
    text.append("(report.txt). A line point is a block of statements or an else-if arm,")
    text.append("a branch point an if or else arm, a case item or a side of a")
    text.append("conditional operator. Points are counted once per module setting and")
    text.append("place in the hierarchy of each testbench, so a module seen by two")
    text.append("testbenches is counted twice. The testbenches and the waived RTL of")
    text.append("dv/coverage_waivers.vlt hold no point.")
    for title, items in (("Problems", problems), ("Notes", notes)):
        if items:
            text += ["", title] + [f"  {item}" for item in items]

    text += ["", "Runs"]
    passed = sum(1 for outcome in outcomes if outcome[0] == "pass")
    text.append(f"  {passed} of {len(outcomes)} runs passed and were merged")
    for outcome, name, _, detail in outcomes:
        if outcome != "pass":
            known = " (known issue)" if name in plan_text["known"] else ""
            text.append(f"  {outcome.upper():8s}{name:28s} {detail}{known}")
    for name, reason in plan_text["skip"].items():
        text.append(f"  LEFT OUT {name:27s} {reason}")
    timed = sorted(((run_seconds(os.path.join(out, "runs", name)), name)
                    for _, name, _, _ in outcomes), reverse=True)
    text.append("  longest: " + ", ".join(f"{name} {seconds:.0f} s"
                                           for seconds, name in timed[:5]))

    text += ["", "Waivers"]
    for waiver in read_waivers(args.waivers):
        text.append(f"  {waiver.where():36s} {waiver.reason}")

    shown, hit, total = totals.get("covergroup", ("-", 0, 0))
    text += ["", f"Cover points of the test plan, {hit} of {total} bins hit, reported only"]
    text += cover_point_lines(rows)

    summary = "\n".join(text) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(summary)
    print(summary.split("\nRuns\n")[0])
    print(f"coverage: summary in {os.path.join(out, 'summary.txt')}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("step", choices=("plan", "runs", "report", "waivers"))
    parser.add_argument("--list", default=os.path.join("dv", "tests.list"))
    parser.add_argument("--waivers", default=os.path.join("dv", "coverage_waivers.vlt"))
    parser.add_argument("--out", default=os.path.join("build", "cov"))
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of each")
    parser.add_argument("--quick", default="", help="testbenches compiled without optimization")
    parser.add_argument("--only", default="", help="tests run, a subset for trying the flow")
    parser.add_argument("--refresh", action="store_true", help="move stale line waivers")
    args = parser.parse_args()
    os.chdir(ROOT)
    step = {"plan": plan, "runs": judge_runs, "report": report, "waivers": waivers}
    return step[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
