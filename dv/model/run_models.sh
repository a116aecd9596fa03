#!/bin/sh
# Check every protocol model configuration with rumur.
# usage: run_models.sh OUTDIR
set -u
out=${1:?usage: run_models.sh OUTDIR}
here=$(dirname "$0")
limit=${MODEL_TIME_LIMIT:-300}
failed=0

mkdir -p "$out"

# Check one configuration against its model
check() {
  name=$1
  model=$2
  echo "model $name: generating verifier"
  cat "$here/cfg/$name.m" "$here/$model" > "$out/$name.m"
  if ! rumur --threads 2 --deadlock-detection stuck --pack-state off \
       --output "$out/$name.c" "$out/$name.m"; then
    echo "FAIL $name: rumur did not accept the model"
    return 1
  fi

  echo "model $name: compiling"
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: verifier did not compile"
    return 1
  fi

  echo "model $name: checking (limit ${limit} s)"
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  status=$?
  secs=$(( $(date +%s) - start ))
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within ${limit} s"
    return 1
  fi
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log"; then
    grep -m1 -A2 "error trace for\|violated" "$out/$name.log"
    echo "FAIL $name: see $out/$name.log"
    return 1
  fi
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$out/$name.log")
  echo "PASS $name: $states states in $secs s"
}

if ! command -v rumur > /dev/null; then
  echo "FAIL model: rumur is not installed"
  exit 1
fi

check pipe_bank gw_pipe.m || failed=1
check pipe_drain gw_pipe.m || failed=1
check pipe_load gw_pipe.m || failed=1
check msg_line gw_msg.m || failed=1
check msg_recall gw_msg.m || failed=1
check msg_pool gw_msg.m || failed=1
check msg_stash gw_msg.m || failed=1
check pipe_atomic gw_pipe.m || failed=1
check msg_atomic gw_msg.m || failed=1
check msg_atomic_miss gw_msg.m || failed=1
check msg_atomic_redo gw_msg.m || failed=1

if [ "$failed" -ne 0 ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
