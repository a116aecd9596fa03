#!/usr/bin/env bash
# Gate-level test of the synthesized netlist
# Usage: tools/gls.sh TOP NETLIST TB_FILELIST TEST SEED OUTDIR
set -uo pipefail

top="$1"
netlist="$2"
tb_list="$3"
test="$4"
seed="$5"
out="$6"
poppy="${POPPY:-poppy}"

fail() {
  echo "gls: FAIL, $1"
  exit 1
}

echo "gls: $top netlist with $tb_list, test $test, seed $seed"
[ -f "$tb_list" ] || fail "the gate-level testbench list $tb_list is not written yet"
command -v "$poppy" >/dev/null || fail "$poppy is not installed"
# shellcheck source=tools/asap7.sh
source tools/asap7.sh || fail "the ASAP7 platform is not complete"

if [ ! -s "$netlist" ]; then
  echo "gls: no netlist yet, synthesizing $top"
  tools/synth.sh "$top" rtl/gw_l2.f "SETS=512" "$(dirname "$netlist")" || fail "synthesis"
fi

# Build the file list: package, cell models, netlist, macro models, testbench
mkdir -p "$out"
{
  echo "+define+GW_GLS"
  echo "rtl/gw_pkg.sv"
  ls "$GW_CELL_MODELS"/*RVT*.v
  [ -f "$GW_CELL_MODELS/empty.v" ] && echo "$GW_CELL_MODELS/empty.v"
  echo "$netlist"
  echo "-f rtl/common/macro_models.f"
  echo "-f $tb_list"
} >"$out/gls.f"

echo "gls: netlist $netlist, $(wc -c <"$netlist") bytes, log $out/gls.log"
start=$SECONDS
"$poppy" sim -f "$out/gls.f" --top tb --seed "$seed" --threads "${TOOL_THREADS:-2}" \
  -nospecify +gls "+TEST=$test" >"$out/gls.log" 2>&1
status=$?
tail -n 20 "$out/gls.log"
echo "gls: ran for $((SECONDS - start)) s"
if [ "$status" -ne 0 ] || ! tail -n 5 "$out/gls.log" | grep -q "TEST PASSED"; then
  fail "the test did not pass (exit $status, log $out/gls.log)"
fi
echo "gls: PASS"
