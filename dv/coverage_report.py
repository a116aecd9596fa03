#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from merged Verilator data."""

import collections
import pathlib
import re
import sys

LIMIT = 90.0
SCOPE = "rtl/"
OUT_OF_SCOPE = ("rtl/common/macro_models/",)
FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            raw = raw.rstrip("\n")
            if raw.startswith("#") or not raw:
                continue
            match = RECORD.match(raw)
            if not match:
                sys.exit(f"coverage: unparsed line in {path}: {raw[:80]!r}")
            fields = dict(FIELD.findall(match.group(1)))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span_lines(point):
    """Source lines a point stands for, from its span field or its own line."""
    span = point.get("S")
    if not span:
        return [int(point["l"])]
    result = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        result.extend(range(int(first), int(last or first) + 1))
    return result


def read_exclusions(path):
    """Excluded line ranges per file and unmet cover points, each with its reason.

    A line exclusion names a file and its reason, and the lines after it that
    begin with "|" give the text of the excluded lines. That text must occur
    exactly once in the file, so the exclusion cannot slide onto other code.
    """
    entries = []
    unmet = {}
    entry = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("|"):
                if entry is None:
                    sys.exit(f"coverage: text on line {number} of {path} follows no file exclusion")
                entry[2].append(line[1:].strip())
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"coverage: exclusion on line {number} of {path} lacks a reason")
            entry = None
            if fields[0].startswith("cover:"):
                unmet[fields[0].removeprefix("cover:")] = fields[1]
            else:
                entry = (number, fields[0], [], fields[1])
                entries.append(entry)

    # Find each excluded text in its file
    excluded = collections.defaultdict(list)
    errors = []
    for number, source, text, reason in entries:
        place = f"exclusion on line {number} of {path} ({source})"
        try:
            with open(source, encoding="latin-1") as handle:
                lines = [line.strip() for line in handle]
        except OSError as error:
            errors.append(f"coverage: {place}: {error.strerror}")
            continue
        found = [index + 1 for index in range(len(lines) - len(text) + 1)
                 if text and lines[index:index + len(text)] == text]
        if len(found) == 1:
            first, last = found[0], found[0] + len(text) - 1
            excluded[source].append((first, last, reason, f"{source}:{first}-{last}"))
        elif not text:
            errors.append(f"coverage: {place} gives no excluded lines")
        elif not found:
            starts = [index + 1 for index, line in enumerate(lines) if line == text[0]]
            errors.append(f"coverage: {place}: its {len(text)} lines are not in the file, "
                          f"its first line {text[0]!r} is at lines {starts or 'none'}")
        else:
            errors.append(f"coverage: {place}: its {len(text)} lines are found "
                          f"{len(found)} times, at lines {found}")
    if errors:
        sys.exit("\n".join(errors))
    return excluded, unmet, len(entries) + len(unmet)


def is_excluded(excluded, used, source, line):
    for first, last, _, where in excluded.get(source, ()):
        if first <= line <= last:
            used.add(where)
            return True
    return False


def ratio(covered, count):
    percent = f"{100.0 * covered / count:5.1f}%" if count else "    -"
    return f"{covered:5}/{count:<5} {percent}"


def main():
    data, exclusion_file, gaps_file = sys.argv[1:4]
    excluded, unmet, exclusion_count = read_exclusions(exclusion_file)
    points = read_points(data)
    used = set()

    # Merge instances, so a point counts once per place in the source
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    user = {}
    for point in points:
        source = point.get("f", "")
        page = point.get("page", "")
        if page.startswith("v_user"):
            key = point.get("o", "")
            user[key] = max(user.get(key, 0), point["count"])
            continue
        if not source.startswith(SCOPE) or source.startswith(OUT_OF_SCOPE):
            continue
        lines.setdefault(source, {})
        branches.setdefault(source, {})
        if page.startswith("v_branch"):
            line = int(point["l"])
            if is_excluded(excluded, used, source, line):
                continue
            key = (line, int(point.get("n", 0)), point.get("o", ""))
            branches[source][key] = max(branches[source].get(key, 0), point["count"])
        if page.startswith(("v_line", "v_branch")):
            for line in span_lines(point):
                if is_excluded(excluded, used, source, line):
                    continue
                lines[source][line] = max(lines[source].get(line, 0), point["count"])

    # Print a table per file
    total = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':40} {'lines':>16} {'branches':>16}")
    gaps = []
    sources = {str(path) for path in pathlib.Path(SCOPE).rglob("*.sv")
               if not str(path).startswith(OUT_OF_SCOPE)}
    for source in sorted(sources | set(lines) | set(branches)):
        line_hits = lines[source]
        branch_hits = branches[source]
        covered_lines = sum(1 for hits in line_hits.values() if hits)
        covered_branches = sum(1 for hits in branch_hits.values() if hits)
        total["lines"][0] += covered_lines
        total["lines"][1] += len(line_hits)
        total["branches"][0] += covered_branches
        total["branches"][1] += len(branch_hits)
        print(f"{source:40} {ratio(covered_lines, len(line_hits))} "
              f"{ratio(covered_branches, len(branch_hits))}")
        for line, column, kind in sorted(k for k, hits in branch_hits.items() if not hits):
            gaps.append(f"{source}:{line} branch, column {column}, {kind}")
        for line in sorted(k for k, hits in line_hits.items() if not hits):
            gaps.append(f"{source}:{line} line")

    # Write the uncovered lines and branches
    with open(gaps_file, "w") as handle:
        handle.write("\n".join(gaps) + ("\n" if gaps else ""))
    print(f"coverage: uncovered lines and branches listed in {gaps_file}")

    # Check the testbenches' cover points, an unmet one only with its reason
    status = 0
    hit_points = sum(1 for hits in user.values() if hits)
    missed = 0
    print(f"{'cover point':40} {'count':>10}")
    for name, hits in sorted(user.items()):
        if hits:
            note = "" if name not in unmet else "  (hit, its exclusion can go)"
        elif name in unmet:
            note = f"  unmet: {unmet[name]}"
        else:
            note = "  NOT HIT"
            missed += 1
        print(f"{name:40} {hits:>10}{note}")
    for name in sorted(set(unmet) - set(user)):
        print(f"coverage: exclusion cover:{name} names no cover point")
        status = 1
    if not user:
        print("coverage: cover points, none found in the testbenches: FAIL")
        status = 1
    else:
        waived = sum(1 for name, hits in user.items() if not hits and name in unmet)
        verdict = "PASS" if not missed else "FAIL"
        print(f"coverage: cover points {hit_points} of {len(user)} hit, {waived} unmet with a reason, "
              f"{missed} unmet without one: {verdict}")
        if missed:
            status = 1

    # Compare with the limit
    for kind, (covered, count) in total.items():
        percent = 100.0 * covered / count if count else 0.0
        verdict = "PASS" if count and percent >= LIMIT else "FAIL"
        print(f"coverage: {kind} {percent:.1f}% ({covered} of {count}), limit {LIMIT}%: {verdict}")
        if verdict == "FAIL":
            status = 1
    for *_, reason, where in (entry for ranges in excluded.values() for entry in ranges):
        if where in used:
            print(f"coverage: lines {where} excluded: {reason}")
        else:
            print(f"coverage: exclusion {where} matches no coverage point")
            status = 1
    print(f"coverage: {exclusion_count} exclusions, each with its reason in the exclusion list")
    return status


if __name__ == "__main__":
    sys.exit(main())
