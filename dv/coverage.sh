#!/usr/bin/env bash
# Line, branch and cover-point coverage in Verilator
set -euo pipefail

full_list="$1"
out="$2"
runs="${3:-2}"
skip="${4:-}"
opt="${COVERAGE_OPT:--O1}"
times="dv/test_times.txt"
mkdir -p "$out"
start=$SECONDS

# Leave out the tests that the skip file names
list="$out/tests.list"
grep -v '^\s*\(#\|$\)' "$full_list" >"$list"
if [ -n "$skip" ]; then
  awk 'FILENAME == ARGV[1] { if ($0 !~ /^#/ && NF) drop[$1] = 1; next } !($1 in drop)' "$skip" "$list" \
    >"$list.kept"
  mv "$list.kept" "$list"
  echo "coverage: $(grep -cv '^\s*\(#\|$\)' "$full_list") tests in $full_list," \
    "$(grep -c . "$list") kept, the others named in $skip"
fi

# Model folder of a file list
model_name() {
  local name
  name=$(echo "${1%.f}" | tr '/' '_')
  echo "${name%_tb}"
}

# User plus system seconds of a finished command
cpu_seconds() {
  awk '/^[0-9.]+ [0-9.]+ [0-9.]+$/ { printf "%.0f", $2 + $3; found = 1 }
    END { if (!found) printf "?" }' "$1" 2>/dev/null || printf "?"
}

# Build one model per file list on every job, then mark it built or failed
# for the runs that wait on it. The model's evaluation code is compiled at
# $opt (-O1 by default) and the rest without optimization. Loops whose body
# exceeds 1,000 statements are left rolled, because unrolling the cover
# module's nested searches gave one C++ function of 248,000 lines that
# took most of the build's time and memory.
build_one() {
  local flist="$1"
  local name begin=$SECONDS
  name=$(model_name "$flist")
  rm -f "$out/$name.built" "$out/$name.failed"
  if /usr/bin/time -f "%e %U %S" -o "$out/$name.build.time" \
    verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
    --unroll-stmts 1000 -j "$runs" -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -f "$flist" --top-module tb -Mdir "$out/$name" >"$out/$name.build.log" 2>&1; then
    echo "coverage: built $flist ($((SECONDS - begin)) s, cpu $(cpu_seconds "$out/$name.build.time") s)"
    touch "$out/$name.built"
  else
    echo "coverage: build of $flist failed, see $out/$name.build.log"
    touch "$out/$name.failed"
    return 1
  fi
}

# Run one line of the list into its own coverage file, once its model is built
run_one() {
  local test="$1" flist="$2" seed="$3"
  shift 3
  local name args=() arg begin limit=1800 code
  name=$(model_name "$flist")

  # Wait for the model
  while [ ! -e "$out/$name.built" ] && [ ! -e "$out/$name.failed" ]; do
    sleep 2
  done
  if [ -e "$out/$name.failed" ]; then
    echo "FAIL $test (its testbench did not build)"
    return 0
  fi
  begin=$SECONDS

  # Take the markers out of the plusargs. The model starts from zero state,
  # so the random-start marker is dropped.
  for arg in "$@"; do
    case "$arg" in
      @RANDOM_INIT) echo "coverage: $test runs from zero register state, not a random one" ;;
      @LIMIT=*) limit=${arg#@LIMIT=} ;;
      *) args+=("$arg") ;;
    esac
  done

  # Let a failed assertion run on to the end, so the test still writes its
  # coverage, and fail the test on any error in its log instead. Stop a run
  # whose log reaches 1 GiB, to keep it from filling the disk.
  rm -f "$out/$test.dat"
  code=0
  (cd "$out" && ulimit -f $((1024 * 1024)) &&
    /usr/bin/time -f "%e %U %S" -o "$test.time" \
      timeout "$limit" "./$name/Vtb" +verilator+seed+"$seed" +verilator+error+limit+1000000 \
      +verilator+coverage+file+"$test.dat" "${args[@]}" >"$test.log" 2>&1) || code=$?
  if [ "$code" -eq 0 ] && ! grep -q "%Error" "$out/$test.log" &&
    grep -v "^- " "$out/$test.log" | tail -n 5 | grep -q "TEST PASSED"; then
    echo "PASS $test ($((SECONDS - begin)) s, cpu $(cpu_seconds "$out/$test.time") s)"
  elif [ "$code" -eq 124 ]; then
    echo "FAIL $test (wall-clock limit of $limit s, cpu $(cpu_seconds "$out/$test.time") s)"
  else
    echo "FAIL $test ($((SECONDS - begin)) s, cpu $(cpu_seconds "$out/$test.time") s)"
  fi
}
export -f model_name cpu_seconds build_one run_one
export out runs opt

# Build the testbenches one at a time, the one with the most recorded test
# time first, while the tests start as their models are ready. Verilator
# splits a build into one C++ file per job. Built in three, the top-level
# testbench needed up to 1.5 GB in one process, and before its large loops
# were left rolled 4.7 GB, so the builds still run one at a time.
rm -f "$out"/*.built "$out"/*.failed
echo "coverage: building testbenches at $opt, one at a time on $runs jobs"
[ -f "$times" ] || times=/dev/null
awk 'FILENAME == ARGV[1] { if ($1 !~ /^#/ && NF == 2) cpu[$1] = $2; next }
  { total[$2] += ($1 in cpu) ? cpu[$1] : 1e9 }
  END { for (flist in total) print total[flist], flist }' "$times" "$list" |
  sort -k1,1gr | awk '{ print $2 }' |
  xargs -I{} bash -c 'build_one "$@"' _ {} &
builds=$!

# Run every line of the list, the longest tests first
total=$(grep -cv '^\s*\(#\|$\)' "$list")
echo "coverage: running $total tests from $list, $runs at a time"
bash dv/order_tests.sh "$times" "$list" |
  xargs -P "$runs" -L 1 bash -c 'run_one "$@"' _ |
  tee "$out/summary.txt"

# Sort the results. Known issues of this build are README lines
# "- `name` in the coverage build: reason", apart from the simulator's.
status=0
passed=0
failed=0
known_failed=0
if ! wait "$builds"; then
  echo "coverage: a testbench did not build"
  status=1
fi
while read -r verdict test detail; do
  known_line=$(grep -m 1 "^- \`$test\` in the coverage build:" README.md || true)
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ -z "$known_line" ] || echo "coverage: $test passes but is listed in README.md"
  elif [[ "$detail" == "(wall-clock limit"* ]]; then
    failed=$((failed + 1))
    echo "coverage: $test stopped at its wall-clock limit, see $out/$test.log"
  elif [ -n "$known_line" ]; then
    known_failed=$((known_failed + 1))
    echo "coverage: known issue: $known_line"
  else
    failed=$((failed + 1))
    echo "coverage: $test failed, see $out/$test.log"
  fi
done < <(grep -E '^(PASS|FAIL) ' "$out/summary.txt")
reported=$(grep -cE '^(PASS|FAIL) ' "$out/summary.txt" || true)
if [ "$reported" -ne "$total" ]; then
  echo "coverage: $total tests listed, $reported reported"
  failed=$((failed + total - reported))
fi
[ "$failed" -eq 0 ] || status=1
echo "coverage: $passed of $total tests passed in $((SECONDS - start)) s"
echo "coverage: $known_failed known issues failed as listed"
echo "coverage: $passed passed, $failed failed"

# Merge the data of the tests that passed, since a failed test shows no
# checked behaviour
dats=()
while read -r verdict test _; do
  if [ "$verdict" != PASS ]; then
    echo "coverage: $test failed, its data is left out"
  elif [ -f "$out/$test.dat" ]; then
    dats+=("$out/$test.dat")
  else
    echo "coverage: $test wrote no coverage data"
    status=1
  fi
done < <(grep -E '^(PASS|FAIL) ' "$out/summary.txt")
if [ "${#dats[@]}" -eq 0 ]; then
  echo "coverage: no coverage data to merge"
  exit 1
fi
echo "coverage: merging the data of ${#dats[@]} tests"
rm -f "$out/all.dat"
verilator_coverage --write "$out/all.dat" "${dats[@]}"
verilator_coverage --write-info "$out/all.info" "$out/all.dat"
python3 dv/coverage_report.py "$out/all.dat" dv/coverage_exclusions.txt \
  "$out/uncovered.txt" || status=1
echo "coverage: finished in $((SECONDS - start)) s"
exit $status
