#!/usr/bin/env python3
"""Layout checks and summary.

Usage: tools/pnr_check.py WORK TOP EQCHECK_RC SUMMARY
"""
import json
import re
import sys
from pathlib import Path


def load_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def main():
    work, top, eq_rc_file, summary_file = sys.argv[1:5]
    logs = Path(work) / "logs" / "asap7" / top / "base"
    rows = []
    failed = []

    def check(name, value, passed, limit):
        shown = "missing" if value is None else value
        verdict = "pass" if passed else "FAIL"
        rows.append(f"| {name:38s} | {str(shown):>12s} | {limit:12s} | {verdict:4s} |")
        if not passed:
            failed.append(name)

    # Read the signoff figures
    signoff = {}
    try:
        text = (logs / "signoff.log").read_text()
    except OSError:
        text = ""
    for match in re.finditer(r"^signoff: (\S+) (.*)$", text, re.M):
        signoff.setdefault(match.group(1), []).append(match.group(2).split())

    def count(key):
        values = signoff.get(key)
        if not values or not values[0] or not values[0][0].isdigit():
            return None
        return int(values[0][0])

    unrouted = count("unrouted")
    check("unrouted signal nets", unrouted, unrouted == 0, "0")
    wiring = count("wiring_faults")
    check("wiring faults (opens, dead ends)", wiring, wiring == 0, "0")

    # Read the router's DRC count
    route = load_json(logs / "5_2_route.json")
    drc = route.get("detailedroute__route__drc_errors")
    check("router DRC violations", drc, drc == 0, "0")

    # Read the slack of each corner and side
    slacks = {(v[0], v[1]): v[2] for v in signoff.get("slack", []) if len(v) == 3}
    for corner in ("WC", "BC"):
        for side, label in (("max", "setup"), ("min", "hold")):
            raw = slacks.get((corner, side))
            try:
                value = float(raw)
            except (TypeError, ValueError):
                value = None
            check(f"worst {label} slack {corner} (ps)", value,
                  value is not None and value >= 0, ">= 0")

    # Read the insertion delay that timed the ports of each corner
    insertion = {v[0]: v[1:] for v in signoff.get("insertion", []) if len(v) == 4}
    for corner in ("WC", "BC"):
        try:
            value, early, late = (float(x) for x in insertion[corner])
        except (KeyError, ValueError):
            value = early = late = None
        check(f"port latency {corner} (ps)", value,
              value is not None and 0 < early <= value <= late, "tree")

    # Read the equivalence result
    try:
        eq_rc = int(Path(eq_rc_file).read_text().strip())
    except (OSError, ValueError):
        eq_rc = None
    check("eqcheck exit code", eq_rc, eq_rc == 0, "0")
    try:
        eq_text = (Path(eq_rc_file).parent / "eqcheck.out").read_text()
        verdict = re.findall(r"Verdict: (.*)$", eq_text, re.M)[-1]
    except (OSError, IndexError):
        verdict = "missing"

    # Collect the size figures
    final = load_json(logs / "6_report.json")
    sizes = [
        ("standard cells", final.get("finish__design__instance__count__stdcell")),
        ("standard cell area (um2)", final.get("finish__design__instance__area__stdcell")),
        ("macros", final.get("finish__design__instance__count__macros")),
        ("macro area (um2)", final.get("finish__design__instance__area__macros")),
        ("die area (um2)", final.get("finish__design__die__area")),
    ]

    lines = [f"Layout of {top}: ASAP7, clock 2083 ps, setup and hold at corners WC and BC", ""]
    lines.append(f"| {'check':38s} | {'result':>12s} | {'target':12s} | {'':4s} |")
    lines.extend(rows)
    lines.append("")
    lines.append(f"eqcheck verdict: {verdict}")
    lines.append("")
    for name, value in sizes:
        lines.append(f"{name:28s}{value if value is not None else 'missing'}")
    lines.append("")
    lines.append("PASS" if not failed else "FAIL: " + ", ".join(failed))
    summary = "\n".join(lines) + "\n"
    Path(summary_file).write_text(summary)
    print(summary, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
