#!/usr/bin/env bash
# Full regression
set -u

sim="$1"
list="$2"
out="$3"
jobs="${4:-2}"
total=$(grep -cv '^\s*\(#\|$\)' "$list")
mkdir -p "$out"
start=$SECONDS
status=0
all_passed=0
all_failed=0
all_known=0

# Add one part's counts from its closing lines, or count every test of the
# list as failed when they are missing
count_part() {
  local part="$1" log="$2" code="$3" prefix="$4"
  local counts known
  counts=$(grep -E "^${prefix}[0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  known=$(grep -E "^${prefix}[0-9]+ known issues failed as listed$" "$log" | tail -n 1)
  if [ -z "$counts" ] || [ -z "$known" ]; then
    echo "regress: $part gave no result, its $total tests count as failed"
    all_failed=$((all_failed + total))
    status=1
    return
  fi
  counts=${counts#"$prefix"}
  known=${known#"$prefix"}
  local passed=${counts%% *} failed known_failed=${known%% *}
  failed=${counts#*, }
  failed=${failed%% *}
  echo "regress: $part: $passed passed, $known_failed known issues, $failed failed"
  all_passed=$((all_passed + passed))
  all_failed=$((all_failed + failed))
  all_known=$((all_known + known_failed))
  if [ "$code" -ne 0 ]; then
    status=1
    [ "$failed" -ne 0 ] || echo "regress: $part failed outside its tests, see $log"
  fi
}

# Run every test and seed in the simulator
echo "regress: $total tests of $list in the simulator, $jobs at a time"
bash dv/run_tests.sh "$sim" "$list" "$out/test" "$jobs" 2>&1 | tee "$out/test.log"
sim_code=${PIPESTATUS[0]}
echo "regress: simulator part ended after $((SECONDS - start)) s"

# Run the same list in the coverage build, with no test skipped
begin=$SECONDS
echo "regress: $total tests of $list in the coverage build, $jobs at a time"
bash dv/coverage.sh "$list" "$out/coverage" "$jobs" "" 2>&1 | tee "$out/coverage.log"
coverage_code=${PIPESTATUS[0]}
echo "regress: coverage part ended after $((SECONDS - begin)) s"

# Report each part, then the whole
count_part "simulator" "$out/test.log" "$sim_code" ""
count_part "coverage build" "$out/coverage.log" "$coverage_code" "coverage: "
echo "regress: $all_known known issues failed as listed, in $((SECONDS - start)) s"
echo "$all_passed passed, $all_failed failed"
[ "$all_failed" -eq 0 ] && [ "$status" -eq 0 ]
