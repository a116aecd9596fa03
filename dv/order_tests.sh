#!/usr/bin/env bash
# Longest tests first
#
# Prints the test lines of a list, longest recorded CPU time first. A test
# without a recorded time goes first, because it may be long.
set -euo pipefail

times="$1"
list="$2"

if [ ! -f "$times" ]; then
  grep -v '^\s*\(#\|$\)' "$list"
  exit 0
fi
awk 'NR == FNR { if ($1 !~ /^#/ && NF == 2) cpu[$1] = $2; next }
  !/^[[:space:]]*(#|$)/ { print (($1 in cpu) ? cpu[$1] : 1e9) "\t" $0 }' "$times" "$list" |
  sort -s -t "$(printf '\t')" -k1,1gr | cut -f2-
