#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged lcov file.

Counts the shipped RTL only. Each exclusion names a file and line and gives
its reason. Prints a table per file and fails below the limit.
"""

import collections
import sys

LIMIT = 90.0
SCOPE = "rtl/"
OUT_OF_SCOPE = ("rtl/common/macro_models/",)


def read_exclusions(path):
    excluded = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            where, reason = line.split(None, 1)
            excluded[where] = reason
    return excluded


def main():
    info, exclusion_file = sys.argv[1], sys.argv[2]
    excluded = read_exclusions(exclusion_file)
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    with open(info) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                source = raw[3:]
            elif raw.startswith("DA:"):
                number, hits = raw[3:].split(",")[:2]
                lines[source][number] = max(lines[source].get(number, 0), int(hits))
            elif raw.startswith("BRDA:"):
                number, block, branch, hits = raw[5:].split(",")
                key = (number, block, branch)
                count = 0 if hits == "-" else int(hits)
                branches[source][key] = max(branches[source].get(key, 0), count)
    total = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':48} {'lines':>14} {'branches':>14}")
    for path in sorted(set(lines) | set(branches)):
        if not path.startswith(SCOPE) or path.startswith(OUT_OF_SCOPE):
            continue
        hit_lines = [n for n, h in lines[path].items() if f"{path}:{n}" not in excluded]
        covered_lines = [n for n in hit_lines if lines[path][n] > 0]
        hit_branches = [k for k in branches[path] if f"{path}:{k[0]}" not in excluded]
        covered_branches = [k for k in hit_branches if branches[path][k] > 0]
        total["lines"][0] += len(covered_lines)
        total["lines"][1] += len(hit_lines)
        total["branches"][0] += len(covered_branches)
        total["branches"][1] += len(hit_branches)
        print(f"{path:48} {len(covered_lines):6}/{len(hit_lines):<7} "
              f"{len(covered_branches):6}/{len(hit_branches):<7}")
    status = 0
    for kind, (covered, count) in total.items():
        percent = 100.0 * covered / count if count else 0.0
        verdict = "PASS" if count and percent >= LIMIT else "FAIL"
        print(f"coverage: {kind} {percent:.1f}% ({covered} of {count}), limit {LIMIT}%: {verdict}")
        if verdict == "FAIL":
            status = 1
    print(f"coverage: {len(excluded)} exclusions, each with its reason in the exclusion list")
    return status


if __name__ == "__main__":
    sys.exit(main())
