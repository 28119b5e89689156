#!/usr/bin/env python3
# =============================================================================
# coverage.py : run plan and verdict of make coverage
# =============================================================================
"""plan writes the builds and runs of the coverage list as a make file, runs
judges each run as the test runner does, and report judges the merged
figures against the minimum. --only runs other tests of the lists, whose
figures are not judged."""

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
SIM_KEYS = ("F", "TOP_TB", "SEED", "DEFINES", "PARAMS", "PLUSARGS")
GATED = ("line", "branch")
ROW = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")

# Testbenches, checkers and models hold no counted line or branch, but their
# covergroups count. The packer's two default items are waived by their text
# until the packer carries its own coverage_off comments.
SCOPE = ['coverage_off -file "dv/*"', 'coverage_off -file "*/verilated_std.sv"']
PACK_FILE = "rtl/ctc_pack.v"
PACK_DEFAULTS = ("default: word = {WORD_W{1'b0}};", "default: state_reg <= S_HDR0;")


def fail(text):
    sys.exit(f"coverage: {text}")


def read(path):
    if not os.path.isfile(path):
        fail(f"no file {path}")
    return open(path, errors="replace").read().splitlines()


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------
def sim_settings(test):
    words = shlex.split(test.command)
    settings = dict(word.split("=", 1) for word in words[2:] if "=" in word)
    if words[:2] != ["make", "sim"] or len(settings) != len(words) - 2 \
            or set(settings) - set(SIM_KEYS) or not {"F", "TOP_TB"} <= set(settings) \
            or any("," in value or "$" in value for value in settings.values()):
        fail(f"test {test.name} is no simulation that the coverage build can take")
    return settings


def scope_lines():
    lines = ["`verilator_config"] + SCOPE
    text = read(PACK_FILE)
    for default in [] if any("coverage_off" in line for line in text) else PACK_DEFAULTS:
        found = [index + 1 for index, line in enumerate(text) if default in line]
        if len(found) != 1:
            fail(f"{PACK_FILE}: '{default}' is on {len(found)} lines, not one")
        lines.append(f'coverage_off -file "{PACK_FILE}" -lines {found[0]}')
    return lines


def timed(folder, log, command):
    return f"start=$$(date +%s); {{ {command}; }} > {folder}/{log} 2>&1; echo $$? > {folder}/rc; " \
           f"echo $$(( $$(date +%s) - start )) > {folder}/seconds"


def plan(args):
    tests = {test.name: test for test in run_tests.read_list(run_tests.list_files(args.tests))}
    names = args.only.split()
    if not names:
        for number, line in enumerate(read(args.list), 1):
            line = line.split("#")[0].strip()
            if len(line.split()) > 1 or line in names:
                fail(f"{args.list}:{number}: unparsed line or repeated name {line!r}")
            names += [line] if line else []
    if not names or set(names) - set(tests):
        fail("no test named " + " ".join(sorted(set(names) - set(tests))))

    out, runtime = args.out, f"{args.out}/runtime"
    os.makedirs(out, exist_ok=True)
    with open(f"{out}/waivers.vlt", "w") as handle:
        handle.write("\n".join(scope_lines()) + "\n")

    runs, builds = [], {}
    for name in names:
        settings = sim_settings(tests[name])
        key = "|".join(settings.get(k, "") for k in ("F", "TOP_TB", "DEFINES", "PARAMS"))
        build = f"{settings['TOP_TB']}_{hashlib.sha1(key.encode()).hexdigest()[:8]}"
        builds.setdefault(build, settings)
        runs.append((name, build, settings))

    # The list holds the longest runs first, and the builds start in the
    # order of their first runs. Make walks on through its list while a
    # target waits for a slot, and comes back to a run whose build is done
    # only after it has started every build. Each build therefore starts its
    # own runs, on the shared slots, as soon as it is done. Every build under
    # way holds a slot, so the first builds, those of the longest runs, are
    # compiled before any other starts and then have the slots to themselves.
    first = list(builds)[:args.first]
    lines = ["include tools/tools.mk", "", ".PHONY: all FORCE", "FORCE:", "",
             "all: " + " ".join(f"{out}/builds/{build}/done" for build in builds), "",
             f"{runtime}/done: FORCE",
             f"\t+@echo build runtime && {{ $(call cov_runtime,{runtime}); }} "
             f"> {out}/runtime.log 2>&1 || {{ tail -n 20 {out}/runtime.log; exit 1; }}",
             "\t@touch $@", ""]
    for build, settings in builds.items():
        folder, words = f"{out}/builds/{build}", []
        os.makedirs(folder, exist_ok=True)
        flist.expand(settings["F"], "rtl", words, set())
        with open(f"{folder}/files.f", "w") as handle:
            handle.write("\n".join(words) + "\n")

        # A build keeps its executable alone, so each one compiles whole
        quick = "1" if settings["TOP_TB"] in args.quick.split() else ""
        call = ",".join([f"{folder}/files.f", settings["TOP_TB"], settings.get("DEFINES", ""),
                         settings.get("PARAMS", ""), f"{folder}/obj", quick,
                         f"{out}/waivers.vlt", runtime])
        compile = [f"\t@rm -rf {folder}/rc {folder}/obj; echo build {build}",
                   f"\t+@{timed(folder, 'build.log', f'$(call cov_build,{call})')}"]
        start = [f"\t+@$(MAKE) --no-print-directory -f {out}/plan.mk "
                 + " ".join(f"{out}/runs/{name}/done" for name, used, _ in runs if used == build),
                 "\t@touch $@", ""]
        if build in first:
            lines += [f"{folder}/compiled: {runtime}/done"] + compile + ["\t@touch $@", "",
                      f"{folder}/done: {folder}/compiled"] + start
        else:
            lines += [f"{folder}/done: {runtime}/done | "
                      + " ".join(f"{out}/builds/{name}/compiled" for name in first)] + compile + start

    for name, build, settings in runs:
        folder, obj = f"{out}/runs/{name}", f"{out}/builds/{build}"
        call = f"{obj}/obj,{settings.get('SEED', '1')},{settings.get('PLUSARGS', '')}," \
               f"{folder}/coverage.dat"
        lines += [f"{folder}/done: FORCE", f"\t@rm -rf {folder} && mkdir -p {folder}",
                  f"\t@if test \"$$(cat {obj}/rc)\" = 0; then echo run {name}; "
                  f"{timed(folder, 'log', f'$(call cov_run,{call})')}; "
                  f"else echo nobuild > {folder}/rc; fi", "\t@touch $@", ""]
    with open(f"{out}/plan.mk", "w") as handle:
        handle.write("\n".join(lines))
    with open(f"{out}/plan.txt", "w") as handle:
        handle.write(("subset\n" if args.only else "list\n") + "".join(
            f"run {name} {build}{' known' if tests[name].known_issue else ''}\n"
            for name, build, _ in runs))
    print(f"coverage: {len(runs)} runs on {len(builds)} builds"
          + (", a subset that is not judged" if args.only else ""))
    return 0


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def read_plan(out):
    lines = read(f"{out}/plan.txt")
    return lines[0] == "subset", [line.split()[1:] for line in lines[1:]]


def outcome(folder, build):
    """Empty for a pass, else what went wrong"""
    rc = open(f"{folder}/rc").read().strip() if os.path.isfile(f"{folder}/rc") else "none"
    if rc == "nobuild":
        errors = [line.strip() for line in read(f"{build}/build.log")
                  if "%Error" in line or "error:" in line]
        return f"testbench did not build: {(errors or ['see build.log'])[0][:120]}"
    lines = read(f"{folder}/log")
    passed = any(line.startswith(run_tests.PASS_LINE) for line in lines)
    if rc == "124":
        return "wall-clock time-out"
    if rc != "0" or not passed or any(run_tests.FAIL_LINE in line for line in lines):
        return f"exit {rc}" + ("" if passed else ", no pass line")
    if not os.path.isfile(f"{folder}/coverage.dat"):
        return "passed but wrote no coverage data"
    return ""


def judge_runs(args):
    _, runs = read_plan(args.out)
    with open(f"{args.out}/runs.txt", "w") as results, \
            open(f"{args.out}/passed.txt", "w") as passed:
        for name, build, *_ in runs:
            folder = f"{args.out}/runs/{name}"
            problem = outcome(folder, f"{args.out}/builds/{build}")
            seconds = read(f"{folder}/seconds")[0] if os.path.isfile(f"{folder}/seconds") else "-"
            results.write(f"{name} {build} {seconds} {problem}\n")
            passed.write("" if problem else f"{folder}/coverage.dat\n")
    if not read(f"{args.out}/passed.txt"):
        fail("no run passed, nothing to merge")
    return 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def section(path, title):
    lines = read(path) + ["end"]
    if title not in lines:
        fail(f"{path} has no '{title}' section")
    start = lines.index(title) + 1
    end = next(index for index in range(start, len(lines)) if not lines[index].startswith(" "))
    return lines[start:end]


def figure(path, line):
    match = ROW.match(line)
    if not match:
        fail(f"{path}: unparsed line {line!r}")
    return match.group(1), float(match.group(2)), int(match.group(3)), int(match.group(4))


def report(args):
    out = args.out
    subset, runs = read_plan(out)
    known = {run[0] for run in runs if run[2:] == ["known"]}
    results = [line.split(" ", 3) for line in read(f"{out}/runs.txt")]
    if [row[:2] for row in results] != [run[:2] for run in runs]:
        fail("the run outcomes do not match the plan")
    problems, notes = [], []

    def judge(text, judged=True):
        (problems if judged else notes).append(text)

    built = set()
    for name, build, _, problem in results:
        if problem:
            judge(f"test {name}: {problem}" + (", a known issue" if name in known else ""),
                  name not in known)
        else:
            built |= set(read(f"{out}/builds/{build}/files.f"))
    modules = {name[:-2] for name in os.listdir("rtl") if name.endswith(".v")}
    missing = sorted(module for module in modules if f"rtl/{module}.v" not in built)
    if missing:
        judge("no passing run builds " + " ".join(missing), not subset)

    totals, unit = {}, None
    for line in section(f"{out}/report.txt", "Coverage Summary:"):
        kind, shown, hit, total = figure(f"{out}/report.txt", line)
        totals[kind] = (shown, hit, total)
    for line in section(f"{out}/report.txt", "Design Unit Coverage Summary:"):
        if not line.startswith("    "):
            unit = line.strip()
        elif unit is None or (figure(f"{out}/report.txt", line)[0] in GATED
                              and unit.split("__")[0] not in modules):
            judge(f"the totals count {unit}, which is no RTL module")

    # Covergroup hierarchy, a name line and a figure line per group, point and bin
    bins = section(f"{out}/bins.txt", "Hierarchy Coverage Summary:") \
        if totals.get("covergroup", (0, 0, 0))[2] else []
    if len(bins) % 2:
        fail(f"{out}/bins.txt: unparsed line {bins[-1]!r}")
    missed = []
    for name, line in zip(bins[0::2], bins[1::2]):
        kind, _, hit, _ = figure(f"{out}/bins.txt", line)
        if kind != "covergroup" or name.startswith("   "):
            fail(f"{out}/bins.txt: unparsed line {name!r}")
        if name.strip().count(".") == 2 and not hit:
            missed.append(name.strip().replace("__vlAnonCG_", ""))

    for kind in GATED + ("covergroup",):
        if not totals.get(kind, (0, 0, 0))[2]:
            judge(f"the tool counts no {kind} point", not subset or kind in GATED)
        elif kind in GATED and totals[kind][0] < args.minimum:
            judge(f"{kind} coverage {totals[kind][0]}% is under {args.minimum:g}%", not subset)
    # Every bin is judged over the whole test list by the test runner
    if missed:
        notes.append(f"{len(missed)} cover-point bins not hit by the coverage list")

    result = "FAIL" if problems else "not judged, a subset" if subset else "PASS"
    text = ["Coverage of the RTL by the coverage list", ""]
    for kind, label in (("line", "Lines"), ("branch", "Branches"), ("covergroup", "Bins")):
        shown, hit, total = totals.get(kind, (0.0, 0, 0))
        text.append(f"{label:9s} {hit:6d} of {total:6d}  {shown:5.1f}%")
    timed = sorted(results, key=lambda row: -int(row[2]) if row[2].isdigit() else 0)
    text += [f"Minimum   {args.minimum:g}% of lines and branches",
             f"Result    {result}", "",
             f"Runs      {sum(1 for row in results if not row[3])} of {len(results)} passed",
             "Longest   " + ", ".join(f"{row[0]} {row[2]} s" for row in timed[:5])]
    for title, items in (("Problems", problems), ("Notes", notes), ("Bins missed", missed)):
        text += ["", title] + [f"  {item}" for item in items] if items else []
    with open(f"{out}/summary.txt", "w") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("plan", "runs", "report"))
    parser.add_argument("--tests", default="dv/tests.list", help="main test list")
    parser.add_argument("--list", default="dv/coverage.list", help="tests run for coverage")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of each")
    parser.add_argument("--quick", default="", help="testbenches compiled without optimization")
    parser.add_argument("--first", type=int, default=3, help="builds compiled before the others")
    parser.add_argument("--only", default="", help="tests run instead of the list, not judged")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)
    os.chdir(ROOT)
    return {"plan": plan, "runs": judge_runs, "report": report}[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
