#!/usr/bin/env bash
# Simulator run of one test
# Usage: tools/sim_run.sh [--stop-first] [--cache DIR] FILELIST SEED [PLUSARGS...]
set -u

# Stop at the first error when asked, and keep the compiled testbench in DIR
extra=()
while [ $# -gt 0 ]; do
  case "$1" in
    --stop-first)
      extra+=(--stop-after-errors 1)
      shift
      ;;
    --cache)
      extra+=(--cache "$2")
      shift 2
      ;;
    *)
      break
      ;;
  esac
done

flist="$1"
seed="$2"
shift 2
exec "${POPPY:-poppy}" sim --threads "${SIM_THREADS:-1}" "${extra[@]}" -f "$flist" --top tb \
  --seed "$seed" "$@"
