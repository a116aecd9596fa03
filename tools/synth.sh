#!/usr/bin/env bash
# Synthesis at the slow corner
# Usage: tools/synth.sh TOP FILELIST PARAMS OUTDIR (PARAMS: name=value words or none)
set -uo pipefail

top="$1"
filelist="$2"
params="$3"
out="$4"
gatesyn="${GATESYN:-gatesyn}"

echo "synth: $top ($params) from $filelist"
if ! command -v "$gatesyn" >/dev/null; then
  echo "synth: FAIL, $gatesyn is not installed"
  exit 1
fi
if [ ! -f "$filelist" ]; then
  echo "synth: FAIL, $filelist is missing"
  exit 1
fi
# shellcheck source=tools/asap7.sh
source tools/asap7.sh || {
  echo "synth: FAIL, the ASAP7 platform is not complete"
  exit 1
}

rm -rf "$out"
mkdir -p "$out"
export GW_TOP="$top" GW_FILELIST="$filelist" GW_PARAMS="$params" GW_OUT="$out"
export GW_SDC="syn/constraints.sdc" GW_THREADS="${TOOL_THREADS:-2}"
# abc, which gatesyn may call, hangs on a long TMPDIR
export TMPDIR=/tmp

start=$SECONDS
"$gatesyn" --run-record "$out/synth.run.json" tools/synth.tcl >"$out/synth.log" 2>&1
status=$?
grep -E '^(synth:|ERROR|Note: \[FLOW-04[0-2]\])' "$out/synth.log"
verdict=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1])).get("end","none"))' \
  "$out/synth.run.json" 2>/dev/null || echo none)
if [ "$status" -ne 0 ] || [ "$verdict" != pass ] || [ ! -s "$out/netlist.v" ]; then
  echo "synth: FAIL (exit $status, verdict $verdict, log $out/synth.log)"
  exit 1
fi
echo "synth: done in $((SECONDS - start)) s"
