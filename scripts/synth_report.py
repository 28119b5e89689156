#!/usr/bin/env python3
# =============================================================================
# synth_report.py : synthesis summary by unit and triplication check
# =============================================================================
"""Write the synthesis summary from the tables of one synthesis run.

The run folder holds design.tsv, instances.tsv and paths.tsv. The script
fails if a table is missing or unreadable, if a listed unit has no cells, if
a configuration copy holds no flops or the copies differ, or if setup is not
met.
"""

import argparse
import csv
import os
import sys


def read_table(path):
    if not os.path.isfile(path):
        sys.exit(f"synth_report: {path} is missing")
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows:
        sys.exit(f"synth_report: {path} holds no rows")
    return rows


def number(row, key, path):
    try:
        return float(row[key])
    except (KeyError, TypeError, ValueError):
        sys.exit(f"synth_report: {path}: bad {key} in {row}")


def unit_of(instance):
    return instance.split("/")[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--run", required=True, help="folder of the run")
    parser.add_argument("--units", default="", help="instances reported as units")
    parser.add_argument("--copies", default="", help="instances of the configuration copies")
    parser.add_argument("--out", required=True, help="summary file")
    args = parser.parse_args()

    design_path = os.path.join(args.run, "design.tsv")
    inst_path = os.path.join(args.run, "instances.tsv")
    paths_path = os.path.join(args.run, "paths.tsv")
    design = {row["name"]: row["value"] for row in read_table(design_path)}
    instances = read_table(inst_path)
    paths = read_table(paths_path)
    for key in ("top", "period_ps", "worst_ps", "tns_ps", "cells", "flops"):
        if key not in design:
            sys.exit(f"synth_report: {design_path} lacks {key}")

    # Sums by unit
    units = {}
    for row in instances:
        unit = unit_of(row["instance"])
        entry = units.setdefault(unit, {"cells": 0, "flops": 0, "macros": 0, "area": 0.0,
                                        "worst": None, "failing": 0})
        entry["cells"] += int(number(row, "cells", inst_path))
        entry["flops"] += int(number(row, "flops", inst_path))
        entry["macros"] += int(number(row, "macros", inst_path))
        entry["area"] += number(row, "area_um2", inst_path)
        entry["failing"] += int(number(row, "failing", inst_path))
        if row["worst_ps"] != "-":
            slack = number(row, "worst_ps", inst_path)
            if entry["worst"] is None or slack < entry["worst"]:
                entry["worst"] = slack

    errors = []
    listed = args.units.split()
    for unit in listed:
        if unit not in units:
            errors.append(f"unit {unit} has no cells in the netlist")
    order = listed + sorted(u for u in units if u not in listed and u != "-")
    if "-" in units:
        order.append("-")

    # Configuration copies
    by_instance = {row["instance"]: row for row in instances}
    copies = []
    for name in args.copies.split():
        flops = int(number(by_instance[name], "flops", inst_path)) if name in by_instance else 0
        copies.append((name, flops))
        if flops == 0:
            errors.append(f"configuration copy {name} holds no flops")
    if copies and len({flops for _, flops in copies}) != 1:
        errors.append("configuration copies hold different numbers of flops")

    worst = float(design["worst_ps"])
    if worst < 0:
        errors.append(f"setup is not met: worst slack {worst:.1f} ps")

    lines = []
    lines.append(f"Synthesis of {design['top']} at the slow corner, "
                 f"period {float(design['period_ps']):.0f} ps")
    lines.append("")
    lines.append(f"  worst setup slack   {worst:10.1f} ps")
    lines.append(f"  total negative      {float(design['tns_ps']):10.1f} ps")
    lines.append(f"  cells               {int(design['cells']):10d}")
    lines.append(f"  flops               {int(design['flops']):10d}")
    lines.append(f"  area                {sum(u['area'] for u in units.values()):10.1f} um2")
    lines.append("")
    lines.append("Slacks use ideal clocks and wires by fan-out, before any repair.")
    lines.append("")
    lines.append("By unit ('-' is the logic of the top itself):")
    lines.append("")
    lines.append(f"  {'unit':<12} {'cells':>8} {'flops':>8} {'macros':>6} "
                 f"{'area um2':>10} {'worst ps':>9} {'failing':>8}")
    for unit in order:
        if unit not in units:
            lines.append(f"  {unit:<12} {'missing':>8}")
            continue
        entry = units[unit]
        worst_text = "-" if entry["worst"] is None else f"{entry['worst']:.1f}"
        lines.append(f"  {unit:<12} {entry['cells']:>8} {entry['flops']:>8} {entry['macros']:>6} "
                     f"{entry['area']:>10.1f} {worst_text:>9} {entry['failing']:>8}")

    if copies:
        lines.append("")
        lines.append("Flops in each configuration copy:")
        lines.append("")
        for name, flops in copies:
            lines.append(f"  {name:<24} {flops:>6}")

    lines.append("")
    lines.append("Worst paths by unit (slack ps, start, end):")
    for unit in order:
        rows = [row for row in paths if row["unit"] == unit]
        if not rows:
            continue
        lines.append("")
        lines.append(f"  {unit}")
        for row in rows:
            lines.append(f"    {float(row['slack_ps']):8.1f}  {row['startpoint']}  ->  {row['endpoint']}")

    lines.append("")
    if errors:
        lines.append("Result: FAIL")
        lines.extend(f"  {error}" for error in errors)
    else:
        lines.append("Result: PASS")

    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
