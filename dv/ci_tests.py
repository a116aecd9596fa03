#!/usr/bin/env python3
"""Test list of make ci"""

import argparse
import collections
import sys

FULL_LIST = "dv/tests.list"
MUTANTS = "dv/mutants/mutants.tsv"
COVERAGE_SKIP = "dv/coverage_skip.txt"
TEST_TIMES = "dv/test_times.txt"

# CPU seconds above which a test's lowest seed may leave make ci
LONG_TEST = 600


def read_tests(path):
    """Lines of a test list as (name, file list, seed, plusargs, text)."""
    tests = []
    with open(path) as handle:
        for text in handle:
            words = text.split()
            if words and not words[0].startswith("#"):
                tests.append((words[0], words[1], int(words[2]), tuple(words[3:]), text))
    return tests


def read_names(path):
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]


def read_times(path):
    times = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2 and not words[0].startswith("#"):
                times[words[0]] = float(words[1])
    return times


def rule_errors(full, regress_only, coverage_skip, times):
    """Names of the regress-only file that the list's rule keeps in make ci."""
    errors = []
    by_name = {test[0]: test for test in full}
    groups = collections.defaultdict(list)
    for name, flist, seed, plusargs, _ in full:
        groups[(flist, plusargs)].append(seed)
    with open(MUTANTS) as handle:
        mutant_tests = {line.split("\t")[7] for line in list(handle)[1:] if line.strip()}

    for name in regress_only:
        if name not in by_name:
            errors.append(f"{name} is not in {FULL_LIST}")
            continue
        _, flist, seed, plusargs, _ = by_name[name]
        seeds = sorted(groups[(flist, plusargs)])
        if seed == seeds[0] and times.get(name, 0) <= LONG_TEST:
            errors.append(f"{name} is the lowest seed of its test, which takes at most"
                          f" {LONG_TEST} CPU seconds in {TEST_TIMES}")
        if name.startswith("top_bound_"):
            errors.append(f"{name} is a life bound test")
        if name in mutant_tests:
            errors.append(f"{name} is the test of a row of {MUTANTS}")
        if name not in coverage_skip:
            errors.append(f"{name} is kept by make coverage ({COVERAGE_SKIP} does not name it)")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("list", help="test list to filter, the full list or a part of it")
    parser.add_argument("regress_only", help="names of the seeds that only make regress runs")
    parser.add_argument("out", help="file to write the make ci lines to")
    args = parser.parse_args()

    # Check the regress-only names against the rule on the full list
    regress_only = read_names(args.regress_only)
    errors = rule_errors(read_tests(FULL_LIST), regress_only, set(read_names(COVERAGE_SKIP)),
                         read_times(TEST_TIMES))
    for error in errors:
        print(f"ci list: {args.regress_only}: {error}", file=sys.stderr)
    if errors:
        return 1

    # Write the lines of the list that make ci runs
    tests = read_tests(args.list)
    kept = [test for test in tests if test[0] not in set(regress_only)]
    with open(args.out, "w") as handle:
        handle.writelines(test[4] for test in kept)
    print(f"ci list: {len(kept)} of the {len(tests)} tests of {args.list},"
          f" {len(tests) - len(kept)} left to make regress")
    return 0


if __name__ == "__main__":
    sys.exit(main())
