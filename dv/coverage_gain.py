#!/usr/bin/env python3
"""Coverage that each test adds to the others"""

import argparse
import collections
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from coverage_report import OUT_OF_SCOPE, SCOPE, read_exclusions, read_points, span_lines  # noqa: E402


def hit_keys(path, excluded):
    """Lines, branches and cover points that one test's data hits."""
    keys = set()
    for point in read_points(path):
        if not point["count"]:
            continue
        source = point.get("f", "")
        page = point.get("page", "")
        if page.startswith("v_user"):
            keys.add(("cover", point.get("o", "")))
            continue
        if not source.startswith(SCOPE) or source.startswith(OUT_OF_SCOPE):
            continue
        if page.startswith("v_branch"):
            keys.add(("branch", source, int(point["l"]), int(point.get("n", 0)), point.get("o", "")))
        if page.startswith(("v_line", "v_branch")):
            keys.update(("line", source, line) for line in span_lines(point))

    # Drop the excluded lines, as the report does
    return {key for key in keys if key[0] == "cover" or not any(
        first <= key[2] <= last for first, last, *_ in excluded.get(key[1], ()))}


def cpu_seconds(path):
    try:
        wall, user, system = path.read_text().split()[-3:]
        return float(user) + float(system)
    except (OSError, ValueError):
        return 0.0


def model_name(flist):
    """Model folder of a file list, as dv/coverage.sh names it."""
    name = flist.removesuffix(".f").replace("/", "_")
    return name.removesuffix("_tb")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="folder of a coverage run of every test")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--skip", help="write the tests that add nothing to this file")
    parser.add_argument("--regress-only", default="dv/regress_only.txt",
                        help="seeds outside make ci, dropped before the others")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    excluded, _, _ = read_exclusions(args.exclusions)

    # Map each test to its file list
    flists = {}
    for line in open(args.list):
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            flists[fields[0]] = fields[1]

    # Read the data of every test that passed
    tests = {}
    failing = set()
    for line in (out / "summary.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0] == "PASS":
            tests[fields[1]] = hit_keys(out / f"{fields[1]}.dat", excluded)
        elif len(fields) >= 2:
            failing.add(fields[1])
    missing = set(flists) - set(tests) - failing
    if missing:
        sys.exit(f"coverage gain: no result for {', '.join(sorted(missing))}")
    print(f"coverage gain: {len(tests)} passing tests read from {out}, {len(failing)} failing")
    run = {name: cpu_seconds(out / f"{name}.time") for name in flists}
    build = {flist: cpu_seconds(out / f"{model_name(flist)}.build.time")
             for flist in set(flists.values())}

    # Count the tests that hit each key
    hits = collections.Counter(key for keys in tests.values() for key in keys)
    kinds = collections.Counter(key[0] for key in hits)
    print("coverage gain: hit by the tests together: "
          + ", ".join(f"{count} {kind} points" for kind, count in sorted(kinds.items())))

    # Print what each test alone hits
    for name, keys in sorted(tests.items()):
        alone = sum(1 for key in keys if hits[key] == 1)
        print(f"{name:32} cpu {run[name]:7.0f} s, {len(keys)} hit, {alone} by this test alone")

    # Drop whole file lists first, the costliest build and runs first, so
    # that their testbenches need no build
    members = collections.defaultdict(list)
    for name in tests:
        members[flists[name]].append(name)
    needed = {flists[name] for name in failing}
    dropped = []
    for flist in sorted(members, key=lambda f: -(build[f] + sum(run[n] for n in members[f]))):
        counts = collections.Counter(key for name in members[flist] for key in tests[name])
        if flist not in needed and all(hits[key] > count for key, count in counts.items()):
            hits.subtract(counts)
            dropped.extend(members[flist])

    # Drop single tests next, the seeds outside make ci first and then the
    # costliest, because make ci runs every test that coverage keeps
    regress_only = set()
    if args.regress_only:
        with open(args.regress_only) as handle:
            regress_only = {line.split()[0] for line in handle
                            if line.strip() and not line.startswith("#")}
    for name in sorted(set(tests) - set(dropped),
                       key=lambda name: (name not in regress_only, -run[name])):
        if all(hits[key] > 1 for key in tests[name]):
            hits.subtract(tests[name])
            dropped.append(name)

    kept = [name for name in flists if name not in dropped]
    cost = sum(run[name] for name in kept) + sum(build[f] for f in {flists[n] for n in kept})
    print(f"coverage gain: {len(dropped)} tests add nothing to the {len(kept)} others, "
          f"which take {cost:.0f} s of CPU time with their builds, against "
          f"{sum(run.values()) + sum(build.values()):.0f} s for every test")
    for name in kept:
        print(f"  kept {name}")

    # Write the skip list in the order of the test list
    if args.skip:
        with open(args.skip, "w") as handle:
            handle.write("# Tests that make coverage leaves out, written by dv/coverage_gain.py from\n"
                         "# a coverage run of every test. Each adds no line, branch or cover point\n"
                         "# to the tests kept, and make regress still runs every one of them.\n")
            handle.writelines(f"{name}\n" for name in flists if name in dropped)


if __name__ == "__main__":
    main()
