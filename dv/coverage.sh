#!/usr/bin/env bash
# Line, branch and cover-point coverage in Verilator
#
# Builds every testbench of the test list once with coverage, runs each line
# of the list on its own seed, merges the results and reports the RTL's line
# and branch coverage against the limit.
set -euo pipefail

list="$1"
out="$2"
jobs="${3:-2}"
mkdir -p "$out"

echo "coverage: building testbenches"
grep -v '^\s*\(#\|$\)' "$list" | awk '{print $2}' | sort -u | while read -r flist; do
  name=$(dirname "$flist" | tr '/' '_')
  verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
    -j "$jobs" -f "$flist" --top-module tb -Mdir "$out/$name" >"$out/$name.build.log" 2>&1 ||
    { echo "coverage: build of $flist failed, see $out/$name.build.log"; exit 1; }
done

echo "coverage: running tests"
status=0
while read -r test flist seed args; do
  name=$(dirname "$flist" | tr '/' '_')
  # shellcheck disable=SC2086
  if (cd "$out" && timeout 1800 "./$name/Vtb" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$test.dat" $args >"$test.log" 2>&1) &&
    tail -n 5 "$out/$test.log" | grep -q "TEST PASSED"; then
    echo "coverage: $test ran"
  elif grep -q "^- \`$test\`:" README.md; then
    echo "coverage: $test failed, a known issue; its coverage still counts"
  else
    echo "coverage: $test failed, see $out/$test.log"
    status=1
  fi
done < <(grep -v '^\s*\(#\|$\)' "$list")

verilator_coverage --write-info "$out/all.info" "$out"/*.dat
python3 dv/coverage_report.py "$out/all.info" dv/coverage_exclusions.txt
exit $status
