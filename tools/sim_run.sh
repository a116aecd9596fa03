#!/usr/bin/env bash
# Simulator run of one test
# Usage: tools/sim_run.sh [--stop-first] FILELIST SEED [PLUSARGS...]
set -u

# Stop at the first error when asked
extra=()
if [ "${1:-}" = --stop-first ]; then
  extra=(--stop-after-errors 1)
  shift
fi

flist="$1"
seed="$2"
shift 2
exec "${POPPY:-poppy}" sim --threads "${TOOL_THREADS:-2}" "${extra[@]}" -f "$flist" --top tb \
  --seed "$seed" "$@"
