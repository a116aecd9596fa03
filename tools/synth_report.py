#!/usr/bin/env python3
"""Synthesis summary, worst slack by unit and the 480 MHz check.

Usage: tools/synth_report.py OUTDIR
"""
import re
import sys
from pathlib import Path


def fail(message):
    print(f"synth: FAIL, {message}")
    sys.exit(1)


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        fail(f"report missing: {error}")
    return ""


def estimate_slack(log, where):
    """Slack of the layout estimate in the FLOW-040 note of a log."""
    match = re.search(r"\[FLOW-040\] (.*)$", log, re.M)
    if not match:
        fail(f"the FLOW-040 note is missing from {where}")
    note = match.group(1)
    spare = re.search(r"met with (-?\d+) ps to spare", note)
    missed = re.search(r"missed by (\d+) ps", note)
    if spare:
        return float(spare.group(1))
    if missed:
        return -float(missed.group(1))
    fail(f"cannot read the slack in {where}: {note}")
    return 0.0


def worst_path(path):
    """Slack, start and end of the first path of a report_checks file."""
    text = read(path)
    end = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", text, re.M)
    start = re.search(r"^Startpoint (\S+),", text, re.M)
    if not end or not start:
        fail(f"no timed path in {path}")
    return float(end.group(2)), start.group(1), end.group(1)


def reset_slack(out, layout_slack):
    """Worst slack from i_rst_n, by the layout estimate and with an ideal clock.

    The estimate lists only the latest paths from ports. Where none of them
    starts at i_rst_n, its paths are known only to be no later than the
    worst path of the estimate, which counts them.
    """
    slack, start, end = worst_path(out / "reset.rpt")
    if start != "i_rst_n":
        fail(f"the worst path of reset.rpt starts at {start}, not at i_rst_n")
    listed = [float(value) for value in re.findall(
        r"^Path from i_rst_n to \S+: .*, slack (-?[\d.]+)$", read(out / "estimate.rpt"), re.M)]
    if listed:
        estimate = f"{min(listed):.1f}"
    else:
        estimate = f"at least {layout_slack:.1f} (no path from i_rst_n listed in estimate.rpt)"
    return estimate, slack, end


def cell_name(pin):
    """Register or macro of a pin, without the cell kind that synthesis adds."""
    name = pin.rsplit("/", 1)[0]
    return name.split("$", 1)[0]


def unit_table(out, log):
    """Worst slack by unit, from the full run and, where needed, alone."""
    units = read(out / "units.list").split()
    if not units:
        fail("units.list names no unit")
    relaxed = "[FLOW-042]" in log
    rows = []
    paths = []
    for name in units:
        to_slack, to_start, to_end = worst_path(out / "units" / f"{name}.to.rpt")
        from_slack, _, _ = worst_path(out / "units" / f"{name}.from.rpt")
        row = [name, f"{to_slack:.1f}", f"{from_slack:.1f}"]
        paths.append(f"{name:10s} in design: {cell_name(to_start)} -> {cell_name(to_end)}")
        if relaxed:
            alone = out / "alone" / name
            alone_log = read(alone / "synth.log")
            match = re.search(r"^worst slack (\S+)$", read(alone / "results.rpt"), re.M)
            if not match or match.group(1) == "none":
                fail(f"no worst slack for unit {name} alone")
            alone_slack, alone_start, alone_end = worst_path(alone / "timing.rpt")
            row += [f"{float(match.group(1)):.1f}",
                    f"{estimate_slack(alone_log, f'the log of unit {name}'):.1f}"]
            paths.append(f"{'':10s} alone:     {cell_name(alone_start)} -> {cell_name(alone_end)}")
        else:
            row += ["not built", "not built"]
        rows.append(row)

    heads = ["unit", "ends in unit", "starts in unit", "alone", "alone, estimate"]
    widths = [max(len(r[i]) for r in rows + [heads]) for i in range(len(heads))]
    lines = ["Worst slack by unit (ps), ideal clock unless marked estimate"]
    for row in [heads] + rows:
        cells = [row[0].ljust(widths[0])] + [row[i].rjust(widths[i]) for i in range(1, len(row))]
        lines.append("  ".join(cells))
    if relaxed:
        lines.append("The full run missed the clock by far (FLOW-042) and built every path to")
        lines.append("the aim of the worst one, so each unit was also built alone under the")
        lines.append("same constraints. Its ports then have the budgets of the top.")
    else:
        lines.append("The full run met its aim, so no unit was built alone.")
    lines.append("Worst path of each unit (start -> end)")
    lines += paths
    return lines


def main():
    out = Path(sys.argv[1])
    results = read(out / "results.rpt")
    log = read(out / "synth.log")
    cells_report = read(out / "cells.rpt")

    # Read the totals of report_results
    figures = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} (\S+)$", results, re.M)
        if not match:
            fail(f"'{key}' not found in results.rpt")
        figures[key] = match.group(1)

    # Read the slack of the layout estimate (FLOW-040)
    layout_slack = estimate_slack(log, "synth.log")

    # Count the macros by type
    macros = {}
    for line in cells_report.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2].startswith("fake"):
            macros[fields[2]] = macros.get(fields[2], 0) + int(fields[0])

    worst = float(figures["worst slack"]) if figures["worst slack"] != "none" else None
    if worst is None:
        fail("no path was timed")
    reset_estimate, reset_worst, reset_end = reset_slack(out, layout_slack)
    lines = [
        "Synthesis at the slow corner (SS, 0.63 V, 100 C), clock 2083 ps (480 MHz)",
        f"cells                 {figures['cells']}",
        f"registers             {figures['registers']}",
        f"area (um2)            {float(figures['area']):.1f}",
        f"worst slack, layout estimate (ps)      {layout_slack:.1f}",
        f"worst slack, ideal clock, wide nets unbuffered (ps)  {worst:.1f}",
        f"total negative slack, ideal clock (ps) {figures['total negative slack']}",
        f"worst slack from i_rst_n, layout estimate (ps)  {reset_estimate}",
        f"worst slack from i_rst_n, ideal clock (ps)      {reset_worst:.1f}",
        f"worst path from i_rst_n, ideal clock: i_rst_n -> {cell_name(reset_end)}",
    ]
    for name in sorted(macros):
        lines.append(f"macro {name:22s}{macros[name]}")
    if (out / "units.list").exists():
        lines.append("")
        lines += unit_table(out, log)
    summary = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(summary)
    print(summary, end="")
    # Judge the clock by the layout estimate, which buffers wide nets as the
    # layout will. The ideal-clock slack leaves them unbuffered. The estimate
    # counts the paths from i_rst_n too.
    if layout_slack < 0:
        fail("the clock of 480 MHz is missed (paths in timing.rpt, estimate.rpt and units/)")
    print("synth: PASS, 480 MHz met at the slow corner")


if __name__ == "__main__":
    main()
