#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage of the test list
# =============================================================================
"""Plan the coverage builds and runs of the test list, then merge their data
and report line and branch coverage of the RTL against a minimum.

plan   writes a make file with one build per testbench setting and one run
       per test, using the coverage functions of the tool include.
report merges the data of the passing runs, applies the exclusion list and
       writes the summary. It fails when a figure is under the minimum, when
       a test fails that is not a known issue, or when anything it needs is
       missing.
"""

import argparse
import collections
import hashlib
import os
import shlex
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flist  # noqa: E402
import run_tests  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM_KEYS = ("F", "TOP_TB", "SEED", "DEFINES", "PARAMS", "PLUSARGS", "RANDOM_INIT")
RTL_PREFIX = "rtl/"
RTL_SUFFIX = ".v"
DATA_HEADER = "# SystemC::Coverage-3"


# -----------------------------------------------------------------------------
# Test list and exclusions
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
    """Return the make variables of a 'make sim' command, or None."""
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


def read_exclusions(path):
    """Return ({test: reason}, [(file, first text, last text, reason)]).

    A test line is 'test NAME REASON'. A code line is
    'code FILE | TEXT | REASON' or 'code FILE | TEXT ... END | REASON': the
    one line of FILE that holds TEXT, or the lines from there to the next
    one that holds END. Text rather than line numbers keeps an entry on its
    code while the file around it changes. 'code FILE | TEXT | ARM | REASON'
    leaves out only the branches of that arm (else, cond_then, ...).
    """
    tests = {}
    code = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            kind = line.split(None, 1)[0]
            if kind == "test":
                fields = line.split(None, 2)
                if len(fields) < 3:
                    sys.exit(f"{path}:{number}: expected 'test NAME REASON'")
                tests[fields[1]] = fields[2]
            elif kind == "code":
                fields = [field.strip() for field in line[len(kind):].split(" | ")]
                if len(fields) not in (3, 4) or not all(fields):
                    sys.exit(f"{path}:{number}: expected 'code FILE | TEXT [| ARM] | REASON'")
                name, text, reason = fields[0], fields[1], fields[-1]
                arm = fields[2] if len(fields) == 4 else ""
                first, _, last = text.partition(" ... ")
                code.append((name, first.strip(), last.strip(), arm, reason))
            else:
                sys.exit(f"{path}:{number}: unknown kind {kind}")
    return tests, code


def find_span(name, first, last):
    """Line numbers of an exclusion, or an error text."""
    path = os.path.join(ROOT, name)
    if not os.path.isfile(path):
        return None, "no such file"
    lines = open(path, errors="replace").read().splitlines()
    starts = [index for index, line in enumerate(lines) if first in line]
    if len(starts) != 1:
        return None, f"'{first}' is on {len(starts)} lines, not one"
    start = starts[0]
    end = start
    if last:
        ends = [index for index in range(start, len(lines)) if last in lines[index]]
        if not ends:
            return None, f"no '{last}' after '{first}'"
        end = ends[0]
    return range(start + 1, end + 2), ""


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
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
    tests = run_tests.read_list(run_tests.list_files(args.list))
    skipped, _ = read_exclusions(args.exclusions)
    unknown = sorted(set(skipped) - {t.name for t in tests})
    if unknown:
        sys.exit(f"coverage: exclusion list skips unknown tests: {' '.join(unknown)}")

    runs = []
    unsupported = []
    for test in tests:
        if test.name in skipped:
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
    order = sorted(builds)
    stamps = [f"{out}/runs/{run.name}/done" for run in runs]
    stamp_build = {f"{out}/runs/{run.name}/done": run.build for run in runs}
    stamp_name = {f"{out}/runs/{run.name}/done": run.name for run in runs}
    # Longest runs of the last report first, then the top-level runs
    durations = read_durations(os.path.join(out, "durations.txt"))
    stamps.sort(key=lambda stamp: (-durations.get(stamp_name[stamp], 0.0),
                                   not stamp_build[stamp].startswith("tb_ctc")))
    lines.append("all: " + " ".join(stamps))
    lines.append("")
    for name in order:
        settings = builds[name]
        folder = f"{out}/builds/{name}"
        os.makedirs(folder, exist_ok=True)
        words = []
        flist.expand(settings["F"], "rtl", words, set())
        with open(os.path.join(folder, "files.f"), "w") as handle:
            handle.write("\n".join(words) + "\n")
        with open(os.path.join(folder, "settings"), "w") as handle:
            for key in ("F", "TOP_TB", "DEFINES", "PARAMS"):
                handle.write(f"{key}={settings.get(key, '')}\n")
        build_args = ",".join([f"{folder}/files.f", settings["TOP_TB"],
                               make_words(settings.get("DEFINES", "")),
                               make_words(settings.get("PARAMS", "")), f"{folder}/obj",
                               "1" if settings["TOP_TB"] in quick else ""])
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
        for run in runs:
            handle.write(f"run {run.name} {run.build}\n")
        for name in unsupported:
            handle.write(f"unsupported {name}\n")
        for name, reason in skipped.items():
            handle.write(f"skip {name} {reason}\n")
        for test in tests:
            if test.known_issue:
                handle.write(f"known {test.name} {test.known_issue}\n")
    print(f"coverage: {len(runs)} runs on {len(builds)} builds, {len(skipped)} skipped, "
          f"{len(unsupported)} not simulations")
    return 0


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_data(path, merged, points):
    """Add the counts of one data file to merged {raw key: count} and to
    points {source key: count}.

    A point is known by its file, line, kind, arm and span, and by its rank
    among points alike in one instance. The index that the data gives it
    changes with the parameters of the module, so it is not used.
    """
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != DATA_HEADER:
        raise ValueError(f"{path}: not a coverage data file")
    instances = collections.defaultdict(list)
    for line in lines[1:]:
        if not line.strip():
            continue
        if not line.startswith("C '"):
            raise ValueError(f"{path}: unparsed line {line[:60]!r}")
        end = line.rindex("'")
        key, count = line[3:end], line[end + 1:].strip()
        if not count.isdigit():
            raise ValueError(f"{path}: unparsed count in {line[:60]!r}")
        merged[key] += int(count)
        point = fields(key)
        instances[(point.get("f", ""), point.get("h", ""))].append((point, int(count)))
    for group in instances.values():
        ranks = collections.Counter()
        for point, count in sorted(group, key=lambda item: int(item[0].get("n", 0))):
            if point.get("t") == "covergroup":
                source = ("covergroup", point.get("page", ""), point.get("h", ""),
                          point.get("bin", ""))
            else:
                base = (point.get("f", ""), int(point.get("l", 0)), point.get("t", ""),
                        point.get("o", ""), point.get("S", ""))
                source = base + (ranks[base],)
                ranks[base] += 1
            points[source] += count


def fields(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def line_set(spans):
    lines = set()
    for span in spans.split(","):
        if not span:
            continue
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


class FileCoverage:
    """Points of one file: {(line, arm, span, rank): count}.

    Every point covers the lines of its span, and a line counts as hit when
    one of its points is. A point other than the entry of a block is one
    outcome of a decision: an if or else arm, a case item or a side of a
    conditional operator.
    """

    def __init__(self):
        self.points = collections.defaultdict(int)

    def lines(self):
        counts = {}
        for (_, _, span, _), count in self.points.items():
            for line in line_set(span):
                counts[line] = max(counts.get(line, 0), count)
        return counts

    def branches(self):
        return {key: count for key, count in self.points.items() if key[1] != "block"}

    def line_figures(self):
        counts = self.lines()
        return sum(1 for count in counts.values() if count), len(counts)

    def branch_figures(self):
        counts = self.branches()
        return sum(1 for count in counts.values() if count), len(counts)


def rtl_coverage(points):
    """Per RTL file, its points merged over instances and builds."""
    files = collections.defaultdict(FileCoverage)
    for source, count in points.items():
        if source[0] == "covergroup":
            continue
        name, line_number, kind, arm, span, rank = source
        if not (name.startswith(RTL_PREFIX) and name.endswith(RTL_SUFFIX)):
            continue
        if kind not in ("line", "branch"):
            continue
        files[name].points[(line_number, arm, span, rank)] += count
    return files


def cover_points(points):
    """{(group, point): {bin: count}} of the covergroups."""
    groups = collections.defaultdict(lambda: collections.defaultdict(int))
    for source, count in points.items():
        if source[0] != "covergroup":
            continue
        _, page, hierarchy, name = source
        group = page.split("/")[-1].replace("__vlAnonCG_", "")
        path = hierarchy.split(".")
        point = path[1] if len(path) > 2 else path[-1]
        groups[(group, point)][name] += count
    return groups


def apply_exclusions(files, code, problems):
    """Drop excluded lines and branches; return notes on each exclusion."""
    notes = []
    for name, first, last, arm, reason in code:
        span, error = find_span(name, first, last)
        where = f"{name}:{span[0]}" + (f"-{span[-1]}" if span and len(span) > 1 else "") \
            if span else name
        if error:
            problems.append(f"exclusion {name} '{first}': {error}, the list is stale")
            continue
        cover = files.get(name, FileCoverage())
        lines_before = set(cover.lines())
        chosen = [key for key in cover.points
                  if key[0] in span and (not arm or key[1] == arm)]
        if not chosen:
            problems.append(f"exclusion {where}: no line or branch there, the list is stale")
            continue
        if any(cover.points[key] for key in chosen):
            problems.append(f"exclusion {where}: a test reaches it, so it is not unreachable")
            continue
        branches = [key for key in chosen if key[1] != "block"]
        for key in chosen:
            del cover.points[key]
        lines = lines_before - set(cover.lines())
        what = f"{arm} arm" if arm else "lines"
        notes.append(f"{where + ' ' + what:40s} lines {len(lines):2d}, branches "
                     f"{len(branches):2d}: {reason}")
    return notes


def spans(numbers):
    numbers = sorted(numbers)
    out = []
    start = previous = None
    for number in numbers:
        if start is None:
            start = previous = number
        elif number == previous + 1:
            previous = number
        else:
            out.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = number
    if start is not None:
        out.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown_percent(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


# -----------------------------------------------------------------------------
# Report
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


def build_sources(folder):
    path = os.path.join(folder, "files.f")
    if not os.path.isfile(path):
        return set()
    return {line.strip() for line in open(path) if line.strip().startswith(RTL_PREFIX)}


def build_error(folder):
    path = os.path.join(folder, "build.log")
    if not os.path.isfile(path):
        return "no build log"
    errors = [line.strip() for line in open(path, errors="replace") if "%Error" in line
              or "error:" in line]
    return errors[0][:150] if errors else "see build.log"


def report(args):
    out = args.out
    problems = []
    plan_path = os.path.join(out, "plan.txt")
    if not os.path.isfile(plan_path):
        sys.exit("coverage: no plan, run the plan step first")
    runs, unsupported, skipped, known = [], [], {}, {}
    for line in open(plan_path):
        kind, name, rest = (line.rstrip("\n").split(" ", 2) + [""])[:3]
        if kind == "run":
            runs.append((name, rest))
        elif kind == "unsupported":
            unsupported.append(name)
        elif kind == "skip":
            skipped[name] = rest
        elif kind == "known":
            known[name] = rest
    _, code = read_exclusions(args.exclusions)

    merged = collections.Counter()
    points = collections.Counter()
    outcomes = []
    for name, build in runs:
        folder = os.path.join(out, "runs", name)
        outcome, detail = run_outcome(folder)
        if outcome == "nobuild":
            detail = build_error(os.path.join(out, "builds", build))
        if outcome == "pass":
            try:
                read_data(os.path.join(folder, "coverage.dat"), merged, points)
            except ValueError as error:
                outcome, detail = "fail", str(error)
        outcomes.append((name, build, outcome, detail))
        if outcome != "pass" and name not in known:
            problems.append(f"test {name}: {outcome}: {detail}")
    for name in unsupported:
        problems.append(f"test {name}: not a simulation the coverage build can take")

    with open(os.path.join(out, "durations.txt"), "w") as handle:
        for name, _ in runs:
            handle.write(f"{name} {run_seconds(os.path.join(out, 'runs', name)):.0f}\n")

    with open(os.path.join(out, "merged.dat"), "w") as handle:
        handle.write(DATA_HEADER + "\n")
        for key in sorted(merged):
            handle.write(f"C '{key}' {merged[key]}\n")
    with open(os.path.join(out, "rtl.dat"), "w") as handle:
        handle.write(DATA_HEADER + "\n")
        for key in sorted(merged):
            name = fields(key).get("f", "")
            if name.startswith(RTL_PREFIX) and name.endswith(RTL_SUFFIX):
                handle.write(f"C '{key}' {merged[key]}\n")

    files = rtl_coverage(points)
    measured = set()
    for name, build, outcome, _ in outcomes:
        if outcome == "pass":
            measured.update(build_sources(os.path.join(out, "builds", build)))
    rtl_files = sorted(RTL_PREFIX + name for name in os.listdir(os.path.join(ROOT, "rtl"))
                       if name.endswith(RTL_SUFFIX))
    for name in rtl_files:
        if name not in measured:
            problems.append(f"{name}: no passing run builds it")
        elif name not in files:
            files[name] = FileCoverage()
    exclusion_notes = apply_exclusions(files, code, problems)

    line_hit = sum(f.line_figures()[0] for f in files.values())
    line_total = sum(f.line_figures()[1] for f in files.values())
    branch_hit = sum(f.branch_figures()[0] for f in files.values())
    branch_total = sum(f.branch_figures()[1] for f in files.values())
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    if not line_total or not branch_total:
        problems.append("no RTL lines or branches measured")
    if line_pct < args.minimum:
        problems.append(f"line coverage {line_pct:.1f}% is under {args.minimum:.0f}%")
    if branch_pct < args.minimum:
        problems.append(f"branch coverage {branch_pct:.1f}% is under {args.minimum:.0f}%")

    text = []
    text.append("Coverage of the RTL by the test list")
    text.append("")
    text.append(f"Lines     {line_hit:6d} of {line_total:6d}  {line_pct:5.1f}%")
    text.append(f"Branches  {branch_hit:6d} of {branch_total:6d}  {branch_pct:5.1f}%")
    text.append(f"Minimum   {args.minimum:.0f}% of each")
    text.append(f"Result    {'FAIL' if problems else 'PASS'}")
    text.append("")
    text.append("Lines are the statements of always and initial blocks, functions and")
    text.append("tasks. Branches are the if and else arms, case items and both sides")
    text.append("of every conditional operator. Continuous assignments without a")
    text.append("conditional operator hold no point. Counts are merged over every")
    text.append("instance and every parameter setting of a module. Files without a")
    text.append("point show a dash.")
    if problems:
        text.append("")
        text.append("Problems")
        text += [f"  {problem}" for problem in problems]

    text.append("")
    text.append("Per file")
    text.append(f"  {'file':32s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    ranked = []
    for name in sorted(files):
        lh, lt = files[name].line_figures()
        bh, bt = files[name].branch_figures()
        ranked.append((percent(lh, lt) + percent(bh, bt), name))
        text.append(f"  {name:32s} {lh:6d}/{lt:<6d} {shown_percent(lh, lt):>6s} "
                    f"{bh:6d}/{bt:<6d} {shown_percent(bh, bt):>6s}")

    text.append("")
    text.append("Runs")
    passed = sum(1 for o in outcomes if o[2] == "pass")
    text.append(f"  {passed} of {len(outcomes)} runs passed and were merged")
    for name, build, outcome, detail in outcomes:
        if outcome != "pass":
            note = " (known issue)" if name in known else ""
            text.append(f"  {outcome.upper():8s}{name:28s} {detail}{note}")
    for name, reason in skipped.items():
        text.append(f"  SKIPPED {name:28s} {reason}")
    timed = sorted(((run_seconds(os.path.join(out, "runs", name)), name) for name, _ in runs),
                   reverse=True)
    text.append("  longest: " + ", ".join(f"{name} {seconds:.0f} s"
                                           for seconds, name in timed[:5]))
    for name in unsupported:
        text.append(f"  NOT RUN {name:28s} not a simulation the coverage build can take")

    text.append("")
    text.append("Exclusions")
    text += [f"  {note}" for note in exclusion_notes] or ["  none"]

    groups = cover_points(points)
    text.append("")
    text.append("Cover points of the covergroups (bins hit of bins defined)")
    if not groups:
        text.append("  no covergroup data")
    bins_hit = bins_total = 0
    for (group, name) in sorted(groups):
        bins = groups[(group, name)]
        hit = [b for b, count in bins.items() if count]
        bins_hit += len(hit)
        bins_total += len(bins)
        missing = sorted(b for b, count in bins.items() if not count)
        shown = " ".join(missing[:12]) + (" ..." if len(missing) > 12 else "")
        text.append(f"  {group + '.' + name:32s} {len(hit):3d}/{len(bins):<3d}"
                    + (f"  unhit: {shown}" if missing else ""))
    if groups:
        text.append(f"  total {bins_hit} of {bins_total} bins "
                    f"({percent(bins_hit, bins_total):.1f}%), reported only")

    text.append("")
    text.append("Uncovered lines and branches, least covered files first")
    for _, name in sorted(ranked):
        cover = files[name]
        lines = [line for line, count in cover.lines().items() if not count]
        branches = sorted(b for b, count in cover.branches().items() if not count)
        if not lines and not branches:
            continue
        text.append(f"  {name}")
        if lines:
            text.append(f"    lines     {spans(lines)}")
        if branches:
            text.append("    branches  " + " ".join(f"{b[0]}:{b[1]}" for b in branches))

    summary = "\n".join(text) + "\n"
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write(summary)
    head = summary.split("\nPer file")[0]
    print(head)
    print(f"coverage: summary in {os.path.join(out, 'summary.txt')}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("step", choices=("plan", "report"))
    parser.add_argument("--list", default=os.path.join("dv", "tests.list"))
    parser.add_argument("--exclusions", default=os.path.join("dv", "coverage_exclusions.txt"))
    parser.add_argument("--out", default=os.path.join("build", "cov"))
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of each")
    parser.add_argument("--quick", default="", help="testbenches compiled without optimization")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.step == "plan":
        return plan(args)
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
