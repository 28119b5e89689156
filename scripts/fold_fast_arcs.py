#!/usr/bin/env python3
# =============================================================================
# fold_fast_arcs.py : fast-corner libraries matched to the slow cells
# =============================================================================
"""Write copies of the fast-corner libraries whose timing groups match the
slow cells.

The layout links every cell to the slow library and takes the fast corner's
values group by group, so a timing group of a fast cell that the slow cell
lacks is refused by the timer. The fast SIMPLE library gives XOR2, XNOR2 and
the half adder's sum an unconditional non-unate group from each input beside
the two conditional groups of the slow library. With that group refused, an
input edge can only take the conditional group of its own sense, which is
larger than the unconditional one in part of the table, so hold slack at the
fast corner would be overstated on paths through those cells.

Each refused group is therefore folded into the other groups of the same pin
pair: every delay and transition entry becomes the smaller of the two. A
non-unate group holds for both input edges, so within the table range the
folded delays are no larger than the fast library's own for any edge. The
fast corner's setup takes the same smaller values on these arcs. A fast
library with no refused group is linked unchanged. Any refused group that
cannot be folded this way stops the script.
"""

import argparse
import gzip
import os
import re
import sys

TABLES = ("cell_rise", "cell_fall", "rise_transition", "fall_transition")


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def write_text(path, text):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "wt") as handle:
        handle.write(text)


def block_end(text, start):
    """Index just past the brace that closes the group opened before start."""
    depth = 1
    index = start
    while depth:
        brace = re.compile(r"[{}]").search(text, index)
        if brace is None:
            raise ValueError("unbalanced braces")
        depth += 1 if brace.group() == "{" else -1
        index = brace.end()
    return index


def groups(text, kind, start=0, end=None):
    """(name, header start, body start, end) of each group of a kind."""
    pattern = re.compile(r"\b%s \(([^)]*)\) \{" % kind)
    end = len(text) if end is None else end
    found = []
    index = start
    while True:
        match = pattern.search(text, index, end)
        if match is None:
            return found
        stop = block_end(text, match.end())
        found.append((match.group(1).strip().strip('"'), match.start(), match.end(), stop))
        index = stop


def attribute(body, name):
    match = re.search(r"\b%s : \"?([^\";]*)\"?;" % name, body)
    return match.group(1).strip() if match else None


def timing_groups(text, cell_start, cell_end):
    """Timing groups of a cell with their output pin and signature."""
    found = []
    for pin, _, pin_body, pin_end in groups(text, "pin", cell_start, cell_end):
        for _, head, body, stop in groups(text, "timing", pin_body, pin_end):
            inner = text[body:stop]
            signature = (pin, attribute(inner, "related_pin"), attribute(inner, "timing_sense"),
                         attribute(inner, "timing_type"), attribute(inner, "when"))
            found.append({"signature": signature, "head": head, "body": body, "end": stop})
    return found


def cells(text):
    return {name: (body, stop) for name, _, body, stop in groups(text, "cell")}


def table(text, start, end, name):
    """Index lines and values of one table of a timing group, or None."""
    found = groups(text, name, start, end)
    if not found:
        return None
    if len(found) > 1:
        raise ValueError(f"{name} given twice")
    _, _, body, stop = found[0]
    inner = text[body:stop]
    values = re.search(r"values \((.*?)\);", inner, re.S)
    indexes = tuple(re.findall(r"index_\d \(\"([^\"]*)\"\);", inner))
    rows = [[float(word) for word in row.split(",")] for row in re.findall(r"\"([^\"]*)\"", values.group(1))]
    return {"indexes": indexes, "rows": rows, "span": (body + values.start(), body + values.end())}


def values_text(rows, indent):
    lines = [", ".join(f"{value:g}" for value in row) for row in rows]
    joined = (", \\\n" + indent).join(f'"{line}"' for line in lines)
    return f"values ( \\\n{indent}{joined} \\\n{indent[:-2]});"


def fold(text, slow_text, library):
    """Fold every refused group of the fast library text. Returns the new
    text and one line per folded group."""
    slow_cells = cells(slow_text)
    edits = []
    notes = []
    for cell, (start, end) in cells(text).items():
        if cell not in slow_cells:
            continue
        slow_start, slow_end = slow_cells[cell]
        kept = {group["signature"] for group in timing_groups(slow_text, slow_start, slow_end)}
        fast = timing_groups(text, start, end)
        for refused in (group for group in fast if group["signature"] not in kept):
            pin, related, sense, kind, when = refused["signature"]
            targets = [group for group in fast if group["signature"] in kept
                       and group["signature"][:2] == (pin, related) and group["signature"][3] == kind]
            if sense != "non_unate" or not targets:
                raise ValueError(f"{library}/{cell} {related} to {pin}: a {sense} group "
                                 f"that the slow cell lacks cannot be folded")
            for name in TABLES:
                source = table(text, refused["body"], refused["end"], name)
                if source is None:
                    continue
                for target in targets:
                    into = table(text, target["body"], target["end"], name)
                    if into is None or into["indexes"] != source["indexes"]:
                        raise ValueError(f"{library}/{cell} {related} to {pin}: {name} "
                                         f"tables differ in their indexes")
                    target.setdefault("folded", {})
                    rows = target["folded"].get(name, into)["rows"]
                    rows = [[min(a, b) for a, b in zip(row, other)]
                            for row, other in zip(rows, source["rows"])]
                    target["folded"][name] = {"rows": rows, "span": into["span"]}
            edits.append((refused["head"], refused["end"], ""))
            notes.append(f"{library}/{cell} {related} to {pin}: folded into "
                         f"{len(targets)} conditional groups")
        for group in fast:
            for name, folded in group.get("folded", {}).items():
                begin, stop = folded["span"]
                line_start = text.rfind("\n", 0, begin) + 1
                indent = " " * (begin - line_start + 2)
                edits.append((begin, stop, values_text(folded["rows"], indent)))

    for begin, stop, new in sorted(edits, reverse=True):
        if not new:
            begin = text.rfind("\n", 0, begin) + 1
        text = text[:begin] + new + text[stop:]
    return text, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--out", required=True, help="folder of the fast-corner libraries")
    parser.add_argument("--pair", nargs=2, action="append", required=True,
                        metavar=("FAST", "SLOW"), help="a fast library and its slow one")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    for fast, slow in args.pair:
        target = os.path.join(args.out, os.path.basename(fast))
        if os.path.lexists(target):
            os.remove(target)
        text = read_text(fast)
        library = re.search(r"library \(([^)]*)\)", text).group(1)
        try:
            folded, notes = fold(text, read_text(slow), library)
        except (ValueError, AttributeError) as error:
            sys.stderr.write(f"fold_fast_arcs.py: {fast}: {error}\n")
            return 1
        if not notes:
            os.symlink(os.path.abspath(fast), target)
            print(f"{os.path.basename(fast)}: linked unchanged")
            continue
        header = (f"/* Generated by scripts/fold_fast_arcs.py from {os.path.basename(fast)}: "
                  f"the groups that {os.path.basename(slow)} lacks are folded into their "
                  f"conditional groups. */\n")
        write_text(target, header + folded)
        print(f"{os.path.basename(fast)}: {len(notes)} groups folded")
        for note in notes:
            print(f"  {note}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
