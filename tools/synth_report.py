#!/usr/bin/env python3
"""Synthesis summary and the 480 MHz check.

Usage: tools/synth_report.py OUTDIR
"""
import re
import sys
from pathlib import Path


def fail(message):
    print(f"synth: FAIL, {message}")
    sys.exit(1)


def main():
    out = Path(sys.argv[1])
    try:
        results = (out / "results.rpt").read_text()
        log = (out / "synth.log").read_text()
        cells_report = (out / "cells.rpt").read_text()
    except OSError as error:
        fail(f"report missing: {error}")

    # Read the totals of report_results
    figures = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} (\S+)$", results, re.M)
        if not match:
            fail(f"'{key}' not found in results.rpt")
        figures[key] = match.group(1)

    # Read the slack of the layout estimate (FLOW-040)
    match = re.search(r"\[FLOW-040\] (.*)$", log, re.M)
    if not match:
        fail("the FLOW-040 note is missing from synth.log")
    estimate = match.group(1)
    spare = re.search(r"met with (-?\d+) ps to spare", estimate)
    missed = re.search(r"missed by (\d+) ps", estimate)
    if spare:
        estimate_slack = float(spare.group(1))
    elif missed:
        estimate_slack = -float(missed.group(1))
    else:
        fail(f"cannot read the slack in: {estimate}")

    # Count the macros by type
    macros = {}
    for line in cells_report.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2].startswith("fake"):
            macros[fields[2]] = macros.get(fields[2], 0) + int(fields[0])

    worst = float(figures["worst slack"]) if figures["worst slack"] != "none" else None
    if worst is None:
        fail("no path was timed")
    lines = [
        "Synthesis at the slow corner (SS, 0.63 V, 100 C), clock 2083 ps (480 MHz)",
        f"cells                 {figures['cells']}",
        f"registers             {figures['registers']}",
        f"area (um2)            {float(figures['area']):.1f}",
        f"worst slack, layout estimate (ps)      {estimate_slack:.1f}",
        f"worst slack, ideal clock, wide nets unbuffered (ps)  {worst:.1f}",
        f"total negative slack, ideal clock (ps) {figures['total negative slack']}",
    ]
    for name in sorted(macros):
        lines.append(f"macro {name:22s}{macros[name]}")
    summary = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(summary)
    print(summary, end="")
    # Judge the clock by the layout estimate, which buffers wide nets as the
    # layout will. The ideal-clock slack leaves them unbuffered.
    if estimate_slack < 0:
        fail("the clock of 480 MHz is missed (paths in timing.rpt and estimate.rpt)")
    print("synth: PASS, 480 MHz met at the slow corner")


if __name__ == "__main__":
    main()
