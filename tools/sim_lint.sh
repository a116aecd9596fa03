#!/usr/bin/env bash
# Simulator build check of one testbench
# Usage: tools/sim_lint.sh FILELIST
set -u
exec "${POPPY:-poppy}" sim --threads "${TOOL_THREADS:-2}" --lint-only --top tb -f "$1"
