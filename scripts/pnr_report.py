#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout summary of each block
# =============================================================================
"""Write the layout summary from the outcome files of each block.

A block passes only if synthesis, layout, the routed timing script and the
equivalence check all ended with 0, every signal net is routed, the router
left no DRC violation, and setup and hold slack are not negative at any
corner. The worst fast-corner hold paths through XOR2 and XNOR2 cells are
listed as well. A missing or unreadable file fails the block.
"""

import argparse
import csv
import json
import os
import sys

STEPS = ("synth", "flow", "signoff", "equiv")
CORNERS = ("WC", "BC")


def read_rc(path):
    try:
        with open(path) as handle:
            word = handle.read().strip()
    except OSError:
        return None
    if word == "skipped":
        return word
    try:
        return int(word)
    except ValueError:
        return None


def read_pairs(path):
    try:
        with open(path, newline="") as handle:
            return {row["name"]: row["value"] for row in csv.DictReader(handle, delimiter="\t")}
    except (OSError, KeyError):
        return {}


def read_rows(path):
    try:
        with open(path, newline="") as handle:
            return list(csv.DictReader(handle, delimiter="\t"))
    except OSError:
        return None


def drc_count(block_dir, block):
    path = os.path.join(block_dir, "logs", "asap7", block, "base", "5_2_route.json")
    try:
        with open(path) as handle:
            return int(json.load(handle)["detailedroute__route__drc_errors"])
    except (OSError, KeyError, ValueError):
        return None


def figure(pairs, key):
    try:
        return float(pairs[key])
    except (KeyError, ValueError):
        return None


def text(value, digits=1):
    if value is None:
        return "-"
    if isinstance(value, (int, str)):
        return str(value)
    return f"{value:.{digits}f}"


def judge(block_dir, block):
    problems = []
    rcs = {step: read_rc(os.path.join(block_dir, f"{step}.rc")) for step in STEPS}
    for step, rc in rcs.items():
        if rc != 0:
            if rc is None:
                state = "did not run"
            elif rc == "skipped":
                state = "was skipped after an earlier failure"
            else:
                state = f"ended with {rc}"
            problems.append(f"{step} {state} (see {step}.log)")

    synth = read_pairs(os.path.join(block_dir, "synth", "design.tsv"))
    signoff = read_pairs(os.path.join(block_dir, "signoff.tsv"))
    drc = drc_count(block_dir, block)

    row = {
        "block": block,
        "synth_cells": synth.get("cells"),
        "routed_cells": signoff.get("cells"),
        "drc": drc,
        "unrouted": signoff.get("unrouted_nets"),
        "equiv": {0: "equal", 1: "NOT EQUAL", 2: "no answer", None: "not run",
                  "skipped": "not run"}.get(rcs["equiv"], f"refused ({rcs['equiv']})"),
    }
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append(f"{drc} router DRC violations")
    if row["unrouted"] is None:
        problems.append("no count of unrouted nets")
    elif row["unrouted"] != "0":
        problems.append(f"{row['unrouted']} nets unrouted")

    for corner in CORNERS:
        for check in ("setup", "hold"):
            for kind in ("ws", "tns"):
                key = f"{corner}_{check}_{kind}_ps"
                row[key] = figure(signoff, key)
            worst = row[f"{corner}_{check}_ws_ps"]
            if worst is None:
                problems.append(f"no {check} slack at {corner}")
            elif worst < 0:
                problems.append(f"{check} slack {worst:.1f} ps at {corner}")

    row["xor_cells"] = signoff.get("BC_hold_xor_cells")
    row["xor_paths"] = read_rows(os.path.join(block_dir, "signoff_paths.tsv"))
    if rcs["signoff"] == 0:
        if row["xor_cells"] is None:
            problems.append("no count of XOR2 and XNOR2 cells")
        elif row["xor_paths"] is None:
            problems.append("no list of hold paths through XOR2 and XNOR2 cells")
        elif row["xor_cells"] != "0" and "BC_hold_xor_ws_ps" not in signoff:
            problems.append("no worst hold slack through XOR2 and XNOR2 cells")
    return row, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="layout folder with one folder per block")
    parser.add_argument("--out", required=True, help="summary file")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    lines = ["Layout of each block at the slow (WC) and fast (BC) corners, period 2495 ps", ""]
    lines.append("Slacks in ps are taken after routing from extracted parasitics.")
    lines.append("")
    header = (f"  {'block':<12} {'cells':>8} {'routed':>8} {'DRC':>5} {'unrouted':>8} "
              f"{'WC setup':>9} {'WC tns':>8} {'WC hold':>8} "
              f"{'BC setup':>9} {'BC tns':>8} {'BC hold':>8}  equivalence")
    lines.append(header)
    failures = {}
    rows = {}
    for block in args.blocks:
        row, problems = judge(os.path.join(args.dir, block), block)
        rows[block] = row
        lines.append(
            f"  {block:<12} {text(row['synth_cells']):>8} {text(row['routed_cells']):>8} "
            f"{text(row['drc']):>5} {text(row['unrouted']):>8} "
            f"{text(row['WC_setup_ws_ps']):>9} {text(row['WC_setup_tns_ps']):>8} "
            f"{text(row['WC_hold_ws_ps']):>8} "
            f"{text(row['BC_setup_ws_ps']):>9} {text(row['BC_setup_tns_ps']):>8} "
            f"{text(row['BC_hold_ws_ps']):>8}  {row['equiv']}")
        if problems:
            failures[block] = problems

    lines.append("")
    lines.append("Worst fast-corner (BC) hold paths through XOR2 and XNOR2 cells, one per endpoint:")
    lines.append("")
    for block, row in rows.items():
        paths = row["xor_paths"] or []
        lines.append(f"  {block}: {text(row['xor_cells'])} cells, {len(paths)} paths listed")
        for path in paths[:3]:
            lines.append(f"    {path['slack_ps']:>8}  {path['cell']}  {path['startpoint']} -> {path['endpoint']}")

    lines.append("")
    if failures:
        lines.append("Result: FAIL")
        for block, problems in failures.items():
            lines.extend(f"  {block}: {problem}" for problem in problems)
    else:
        lines.append("Result: PASS")

    text_out = "\n".join(lines) + "\n"
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text_out)
    sys.stdout.write(text_out)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
