#!/usr/bin/env python3
"""Mutation testing of the RTL.

draw: picks lines of a unit's files with shuf, half of them control logic,
and appends one row per line to the table with the first operator of the
fixed list that applies. With --since, only lines added after that commit
are drawn, so that a new feature gets rows of its own. Rows are only ever
added.

run: applies each row of the table to a copy of the repository, checks that
the copy still builds, and runs the row's test there, the rows of the longest
tests first. A mutant is killed when the test fails on its own (a failed
check, assertion or the cycle watchdog). A build error, a wall-clock time-out
or a log that reaches its size limit is not a kill.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
TIMES = "dv/test_times.txt"
LOG_LIMIT = 1 << 30
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=(?!=)", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|grant|state|busy|credit|full|empty|"
                     r"alloc|free|pending|hit|match|stall|replay|_r\b|_nxt\b)")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|import|module|endmodule|"
                  r"parameter|localparam|input|output|typedef|for\s*\(|`)|\$(error|fatal)")


def mutate(text):
    for pattern, new in OPERATORS:
        out, count = re.subn(pattern, new, text, count=1)
        if count:
            return out
    return None


def synthesized(lines):
    """Marks the lines that synthesis reads: simulation-only blocks are out."""
    keep = []
    depth = 0
    for line in lines:
        if re.match(r"^\s*`ifndef\s+SYNTHESIS", line):
            depth += 1
        elif depth and re.match(r"^\s*`if", line):
            depth += 1
        elif depth and re.match(r"^\s*`endif", line):
            depth -= 1
            keep.append(False)
            continue
        keep.append(depth == 0)
    return keep


def eligible(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    result = {"control": [], "data": []}
    keep = synthesized(lines)
    for index, line in enumerate(lines):
        code = line.split("//")[0]
        if not code.strip() or SKIP.match(line) or not keep[index]:
            continue
        # An if whose body is an elaboration-time error is a parameter check
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if re.match(r"^\s*\$(error|fatal)", following):
            continue
        if mutate(code) is None:
            continue
        kind = "control" if CONTROL.search(code) else "data"
        result[kind].append(f"{path}:{index + 1}")
    return result


def draw_lines(items, count, seed):
    tmp = f"/tmp/mutate_{os.getpid()}.txt"
    with open(tmp, "w") as handle:
        handle.write("\n".join(items) + "\n")
    source = f"/tmp/mutate_{os.getpid()}.seed"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 8192).encode())
    drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", tmp],
                           stdout=subprocess.PIPE, check=True)
    os.remove(tmp)
    os.remove(source)
    return drawn.stdout.decode().split()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(path, since):
    """Line numbers of path that were added after commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path],
                          stdout=subprocess.PIPE, check=True).stdout.decode()
    added = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        added.update(range(first, first + count))
    return added


def cmd_draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "data": []}
    for path in args.files:
        added = added_lines(path, args.since) if args.since else None
        for kind, items in eligible(path).items():
            pools[kind] += [item for item in items
                            if tuple(item.rsplit(":", 1)) not in taken and
                            (added is None or int(item.rsplit(":", 1)[1]) in added)]
    control = (args.count + 1) // 2
    picks = [("control", item) for item in draw_lines(pools["control"], control, args.seed)]
    data = args.count - len(picks)
    picks += [("data", item) for item in draw_lines(pools["data"], data, args.seed)]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind, item in picks:
        path, line = item.rsplit(":", 1)
        with open(path) as handle:
            old = handle.read().split("\n")[int(line) - 1]
        new = mutate(old.split("//")[0].rstrip())
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": line,
                     "kind": kind, "old": old.strip(), "new": new.strip(),
                     "test": args.test, "waiver": ""})
        print(f"drew mutant {next_id}: {path}:{line} ({kind})")
        next_id += 1
    write_table(rows)


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # follow a line that moved, as long as its text is unique in the file
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def read_times():
    """CPU seconds of each test from the last recorded make test run."""
    times = {}
    if os.path.exists(TIMES):
        with open(TIMES) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and not words[0].startswith("#"):
                    times[words[0]] = float(words[1])
    return times


def run_one(row, sim, lint, build, tests):
    start = time.monotonic()
    row, verdict, note = try_row(row, sim, lint, build, tests)
    return row, verdict, note, round(time.monotonic() - start)


def try_row(row, sim, lint, build, tests):
    root = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(root, ignore_errors=True)
    # Copy only the sources a test reads, so that no build folder, whatever
    # its name, is copied into the mutant's own
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(folder, os.path.join(root, folder),
                        ignore=shutil.ignore_patterns("build"))
    if not apply(row, root):
        return row, "gone", "line no longer matches"
    flist, seed, plusargs = tests[row["test"]]
    log = os.path.join(root, "mutant.log")
    # bound the log, since a mutant can make a test print without end
    limited = ["bash", "-c", f'ulimit -f {LOG_LIMIT >> 10} && exec "$@"', "limit"]
    built = subprocess.run(lint + [flist], cwd=root, stdout=subprocess.DEVNULL,
                           stderr=subprocess.DEVNULL)
    if built.returncode != 0:
        return row, "no-build", "does not build"
    try:
        with open(log, "w") as out:
            result = subprocess.run(limited + sim.split()
                                    + [flist, seed] + plusargs,
                                    cwd=root, stdout=out, stderr=subprocess.STDOUT, timeout=1200)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock time-out (not a kill)"
    if os.path.getsize(log) >= LOG_LIMIT:
        return row, "log-limit", f"log reached {LOG_LIMIT >> 20} MiB (not a kill)"
    # read only the end, since a mutant that fails every cycle can leave a
    # log of many GB
    with open(log, "rb") as handle:
        handle.seek(max(0, os.path.getsize(log) - 2000))
        tail = handle.read().decode(errors="replace")
    if result.returncode != 0 or "TEST PASSED" not in tail:
        shutil.rmtree(root, ignore_errors=True)
        return row, "killed", ""
    return row, "survived", ""


def cmd_run(args):
    tests = {}
    with open(args.tests) as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                tests[words[0]] = (words[1], words[2], words[3:])
    rows = [row for row in read_table() if row["unit"] in args.units]
    # start the rows of the longest tests first, so the last rows to finish are short
    times = read_times()
    rows.sort(key=lambda row: -times.get(row["test"], float("inf")))
    os.makedirs(args.build, exist_ok=True)
    lint = args.lint.split()
    failed = 0
    killed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.sim, lint, args.build, tests) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, note, seconds = future.result()
            waived = bool(row["waiver"])
            print(f"mutant {row['id']} {row['file']}:{row['line']} {verdict} ({seconds} s)"
                  f"{' (waived: ' + row['waiver'] + ')' if waived and verdict == 'survived' else ''}"
                  f"{' ' + note if note else ''}", flush=True)
            if verdict == "killed":
                killed += 1
            elif not (verdict == "survived" and waived):
                failed += 1
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--test", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--seed", type=int, default=1)
    draw.add_argument("--since", help="draw only lines added after this commit")
    draw.add_argument("files", nargs="+")
    run = sub.add_parser("run")
    run.add_argument("--sim", required=True)
    run.add_argument("--lint", required=True)
    run.add_argument("--tests", default="dv/tests.list")
    run.add_argument("--build", default="build/mutants")
    run.add_argument("--jobs", type=int, default=4)
    run.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.command == "draw":
        cmd_draw(args)
        return 0
    return cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())
