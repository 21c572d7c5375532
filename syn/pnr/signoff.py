#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def read_signoff(path):
    if not path.is_file():
        fail(f"no sign-off report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "slack" and len(words) == 4:
                figures[("slack", words[1], words[2])] = None if words[3] == "none" else float(words[3])
            elif words[0] in ("nets", "unrouted", "cells", "drc") and len(words) == 2:
                figures[words[0]] = int(words[1])
            else:
                fail(f"{path}: line not understood: {line}")
        except ValueError:
            fail(f"{path}: figure not understood: {line}")
    for key in ["nets", "unrouted", "cells", "drc"] + [("slack", c, k) for c in CORNERS for k in CHECKS]:
        if key not in figures:
            fail(f"{path}: no figure for {key if isinstance(key, str) else ' '.join(key)}")
    return figures


def synthesized_cells(path):
    if not path.is_file():
        fail(f"no cell report {path}")
    match = re.search(r"^\s*(\d+)\s+[\d.]+\s+cells$", path.read_text(), re.M)
    if not match:
        fail(f"{path}: no cell count")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--cells", type=Path, required=True)
    parser.add_argument("--synth-seconds", type=int, required=True)
    parser.add_argument("--layout-seconds", type=int, required=True)
    args = parser.parse_args()

    figures = read_signoff(args.reports / "6_signoff.rpt")
    misses = []
    print(f"unit {args.unit}")
    print(f"cells synthesized {synthesized_cells(args.cells)}, laid out {figures['cells']}")
    print(f"nets {figures['nets']}, unrouted {figures['unrouted']}")
    if figures["nets"] == 0:
        misses.append("no signal net found")
    if figures["unrouted"] != 0:
        misses.append(f"{figures['unrouted']} nets unrouted")
    print(f"DRC violations {figures['drc']}")
    if figures["drc"] != 0:
        misses.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures[("slack", corner, check)]
            if slack is None:
                print(f"{corner} {check} slack: no constrained path")
                misses.append(f"{corner} {check}: no constrained path")
                continue
            print(f"{corner} {check} slack {slack:.1f} ps")
            if slack < 0:
                misses.append(f"{corner} {check} slack {slack:.1f} ps")
    print(f"synthesis {args.synth_seconds} s, layout {args.layout_seconds} s")
    if misses:
        fail(f"{args.unit}: " + ", ".join(misses))
    print(f"PASS {args.unit}")


if __name__ == "__main__":
    main()
