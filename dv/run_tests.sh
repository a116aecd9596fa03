#!/usr/bin/env bash
# Test runner
#
# Runs every line of a test list (name, file list, seed, plusargs) with the
# simulator command given, in parallel. A test passes only when the simulator
# exits 0 and its log ends with "TEST PASSED". A failing test named in the
# known-issues list of the README (a line "- `name`: reason") is reported as a
# known issue and does not fail the run.
set -u

sim="$1"
list="$2"
out="$3"
jobs="${4:-2}"
known="README.md"

mkdir -p "$out"

run_one() {
  local name="$1" flist="$2" seed="$3"
  shift 3
  local log="$out/$name.log"
  local start=$SECONDS
  local args=() arg
  # replace the random-start marker with the simulator's options for it
  for arg in "$@"; do
    if [ "$arg" = @RANDOM_INIT ]; then
      # shellcheck disable=SC2206
      args+=($RANDOM_INIT)
    else
      args+=("$arg")
    fi
  done
  # shellcheck disable=SC2086
  if timeout 1800 $sim -f "$flist" --top tb --seed "$seed" "${args[@]}" >"$log" 2>&1 &&
    tail -n 5 "$log" | grep -q "TEST PASSED"; then
    echo "PASS $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $name ($((SECONDS - start)) s, log $log)"
  fi
}
export -f run_one
export sim out RANDOM_INIT

echo "test: running $(grep -cv '^\s*\(#\|$\)' "$list") tests from $list with $jobs jobs"
grep -v '^\s*\(#\|$\)' "$list" |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ |
  tee "$out/summary.txt"

passed=0
failed=0
known_failed=0
while read -r verdict name _; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if grep -q "^- \`$name\`:" "$known" 2>/dev/null; then
      echo "note: $name passes but is listed in $known"
    fi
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

echo "$known_failed known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
