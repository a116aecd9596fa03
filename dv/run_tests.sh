#!/usr/bin/env bash
# Test runner
#
# Runs every line of a test list (name, file list, seed, plusargs) with the
# simulator command given, in parallel, the longest tests of dv/test_times.txt
# first. A test passes only when the simulator exits 0 and its log ends with
# "TEST PASSED". A failing test named in the known-issues list of the README
# (a line "- `name`: reason") is reported as a known issue and does not fail
# the run, unless it was stopped at its wall-clock limit. That limit is
# 1,800 s, or the seconds of an @LIMIT=s marker on the test's line.
set -u

sim="$1"
list="$2"
out="$3"
jobs="${4:-2}"
known="README.md"
times="dv/test_times.txt"
log_limit_kb=$((1024 * 1024))

mkdir -p "$out"

# User plus system seconds of a finished run
cpu_seconds() {
  awk '/^[0-9.]+ [0-9.]+ [0-9.]+$/ { printf "%.0f", $2 + $3; found = 1 }
    END { if (!found) printf "?" }' "$out/$1.time" 2>/dev/null || printf "?"
}

run_one() {
  local name="$1" flist="$2" seed="$3"
  shift 3
  local log="$out/$name.log"
  local start=$SECONDS
  local args=() arg limit=1800 code
  # Take the markers out of the plusargs
  for arg in "$@"; do
    case "$arg" in
      @RANDOM_INIT)
        # shellcheck disable=SC2206
        args+=($RANDOM_INIT)
        ;;
      @LIMIT=*) limit=${arg#@LIMIT=} ;;
      *) args+=("$arg") ;;
    esac
  done
  # Stop a run whose log reaches the limit, to keep a failing test from
  # filling the disk
  ulimit -f "$log_limit_kb"

  # Record wall and CPU seconds of the run beside its log
  # shellcheck disable=SC2086
  /usr/bin/time -f "%e %U %S" -o "$out/$name.time" \
    timeout "$limit" $sim "$flist" "$seed" "${args[@]}" >"$log" 2>&1
  code=$?
  if [ "$code" -eq 0 ] && tail -n 5 "$log" | grep -q "TEST PASSED"; then
    echo "PASS $name ($((SECONDS - start)) s, cpu $(cpu_seconds "$name") s)"
  elif [ "$code" -eq 124 ]; then
    echo "FAIL $name (wall-clock limit of $limit s, cpu $(cpu_seconds "$name") s, log $log)"
  else
    echo "FAIL $name ($((SECONDS - start)) s, cpu $(cpu_seconds "$name") s, log $log)"
    if [ "$(stat -c %s "$log")" -ge $((log_limit_kb * 1024)) ]; then
      echo "note: the log of $name reached $((log_limit_kb / 1024)) MiB and the run was stopped" >&2
    fi
  fi
}
export -f run_one cpu_seconds
export sim out RANDOM_INIT log_limit_kb

start=$SECONDS
echo "test: running $(grep -cv '^\s*\(#\|$\)' "$list") tests from $list with $jobs jobs"
bash dv/order_tests.sh "$times" "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ |
  tee "$out/summary.txt"

# Write the CPU seconds of each test, the source of dv/test_times.txt
{
  echo "# CPU seconds (user plus system) of each test, written by dv/run_tests.sh"
  grep -E '^(PASS|FAIL) ' "$out/summary.txt" | awk '{ print $2 }' | sort |
    while read -r name; do
      cpu=$(cpu_seconds "$name")
      [ "$cpu" = "?" ] || echo "$name $cpu"
    done
} >"$out/times.txt"

passed=0
failed=0
known_failed=0
while read -r verdict name detail; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if grep -q "^- \`$name\`:" "$known" 2>/dev/null; then
      echo "note: $name passes but is listed in $known"
    fi
  elif [[ "$detail" == "(wall-clock limit"* ]]; then
    failed=$((failed + 1))
    echo "failed: $name, stopped at its wall-clock limit"
  elif grep -q "^- \`$name\`:" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known issue: $(grep "^- \`$name\`:" "$known")"
  else
    failed=$((failed + 1))
    echo "failed: $name"
    tail -n 20 "$out/$name.log" | sed 's/^/  | /'
  fi
done <"$out/summary.txt"

total=$(grep -cv '^\s*\(#\|$\)' "$list")
if [ $((passed + failed + known_failed)) -ne "$total" ]; then
  echo "error: $total tests listed, $((passed + failed + known_failed)) reported"
  failed=$((failed + total - passed - known_failed))
fi

echo "test: finished in $((SECONDS - start)) s, with $(awk '!/^#/ { sum += $2 } END { print sum + 0 }' \
  "$out/times.txt") CPU seconds of tests"
echo "$known_failed known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
