#!/usr/bin/env bash
# Print a file list and every list that it includes with -f, in order
set -uo pipefail

walk() {
  local list="$1"
  echo "$list"
  if [ -f "$list" ]; then
    awk '$1 == "-f" {print $2}' "$list" | while read -r inner; do
      walk "$inner"
    done
  fi
}

walk "$1"
