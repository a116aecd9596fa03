#!/usr/bin/env bash
# Layout of one block
# Usage: tools/pnr.sh TOP FILELIST PARAMS OUTDIR
set -uo pipefail

top="$1"
filelist="$2"
params="$3"
out="$(mkdir -p "$4" && cd "$4" && pwd -P)"
laypnr="${LAYPNR:-laypnr}"
threads="${TOOL_THREADS:-2}"
start=$SECONDS

fail() {
  echo "pnr: FAIL, $1"
  exit 1
}

echo "pnr: $top ($params) into $out"
laypnr_path=$(command -v "$laypnr") || fail "$laypnr is not installed"
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] ||
  fail "FLOW_HOME does not name the OpenROAD flow scripts"

# Take a copy of the sources, so that synthesis, layout and the reference of
# the equivalence check all read the same text while the tree may change
snapshot="$out/src"
rm -rf "$snapshot"
mkdir -p "$snapshot"
cp -r rtl syn tools "$snapshot"/ || fail "the sources could not be copied"
cd "$snapshot" || fail "no copy of the sources"
echo "pnr: working on a copy of rtl, syn and tools in $snapshot"

# Synthesize at the slow corner
tools/synth.sh "$top" "$filelist" "$params" "$out/synth" || fail "synthesis"

# Lay out under the flow scripts, with laypnr as the OpenROAD executable
work="$out/orfs"
results="$work/results/asap7/$top/base"
rm -rf "$work"
mkdir -p "$work"
flow() {
  make --no-print-directory -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$top" DESIGN_NICKNAME="$top" \
    WORK_HOME="$work" GW_NETLIST="$out/synth/netlist.v" \
    OPENROAD_EXE="$laypnr_path" NUM_CORES="$threads" "$@"
}
echo "pnr: layout started, log $work/flow.log"
# Copy the netlist in as the flow's synthesis result, then run every later
# stage without remaking it. Print each stage as it ends.
{
  flow do-yosys &&
    flow -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish
} 2>&1 | tee "$work/flow.log" |
  grep --line-buffered -E '^[0-9]_[0-9a-z_]+ +[0-9]+ +[0-9]+' | sed -u 's/^/pnr: stage /'
status=${PIPESTATUS[0]}
[ "$status" -eq 0 ] || fail "the layout flow stopped (exit $status, log $work/flow.log)"
[ -s "$results/6_final.v" ] || fail "the flow wrote no routed netlist"
echo "pnr: layout done after $((SECONDS - start)) s"

# Read the sign-off figures of the routed block
flow run RUN_SCRIPT="$PWD/tools/pnr_signoff.tcl" RUN_LOG_NAME_STEM=signoff \
  >"$work/signoff.log" 2>&1 || echo "pnr: the sign-off script stopped (log $work/signoff.log)"
grep '^signoff:' "$work/signoff.log"

# Prove the routed netlist equal to the RTL
tools/eqcheck.sh "$top" "$filelist" "$params" "$results/6_final.v" \
  "$out/synth/stages" "$out/eqcheck"
eq_status=$?

# Check routing, DRC, timing and equivalence, and write the summary
python3 tools/pnr_check.py "$work" "$top" "$out/eqcheck/eqcheck.rc" "$out/summary.txt"
check_status=$?
echo "pnr: finished after $((SECONDS - start)) s"
if [ "$eq_status" -ne 0 ] || [ "$check_status" -ne 0 ]; then
  fail "see $out/summary.txt"
fi
echo "pnr: PASS, summary in $out/summary.txt"
