#!/usr/bin/env bash
# Synthesis at the slow corner
# Usage: tools/synth.sh TOP FILELIST PARAMS OUTDIR [units]
# (PARAMS: name=value words or none; units: also report the worst slack of
# each unit of gw_l2)
set -uo pipefail

top="$1"
filelist="$2"
params="$3"
out="$4"
units="${5:-}"
gatesyn="${GATESYN:-gatesyn}"

# Units of gw_l2: name, cell pattern in the flat netlist, module, and whether
# the module takes the SETS parameter of the full design
unit_table="
tracker    g_bank*.u_bank.u_tracker.*     gw_tracker       no
lookup     g_bank*.u_bank.u_pipe.*        gw_bank_pipe     yes
data       g_bank*.u_bank.u_data_array.*  gw_data_array    yes
ingress    u_ingress.*                    gw_core_ingress  no
egress     u_egress.*                     gw_core_egress   no
memory     u_mem_if.*                     gw_mem_if        no
regulator  u_bw_regulator.*               gw_bw_regulator  no
control    u_ctrl_regs.*                  gw_ctrl_regs     yes
io         u_io_port.*                    gw_io_port       no
maint      u_maint.*                      gw_maint         yes
prefetch   u_prefetch.*                   gw_prefetch      no
"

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
export GW_SDC="syn/constraints.sdc" GW_THREADS="${TOOL_THREADS:-2}"
# abc, which gatesyn may call, hangs on a long TMPDIR
export TMPDIR=/tmp

# Run one synthesis: TOP PARAMS OUTDIR; a nonzero result is a failed run
run_gatesyn() {
  local run_out="$3" status verdict
  mkdir -p "$run_out"
  GW_TOP="$1" GW_FILELIST="$filelist" GW_PARAMS="$2" GW_OUT="$run_out" \
    "$gatesyn" --run-record "$run_out/synth.run.json" tools/synth.tcl >"$run_out/synth.log" 2>&1
  status=$?
  grep -E '^(synth:|ERROR|Note: \[FLOW-04[0-2]\])' "$run_out/synth.log"
  verdict=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1])).get("end","none"))' \
    "$run_out/synth.run.json" 2>/dev/null || echo none)
  if [ "$status" -ne 0 ] || [ "$verdict" != pass ] || [ ! -s "$run_out/results.rpt" ]; then
    echo "synth: FAIL (exit $status, verdict $verdict, log $run_out/synth.log)"
    return 1
  fi
}

# Pass the unit patterns to the full run
if [ "$units" = units ]; then
  GW_UNITS=$(awk 'NF == 4 { printf "%s %s ", $1, $2 }' <<<"$unit_table")
  export GW_UNITS
  printf '%s' "$unit_table" | awk 'NF == 4 { print $1 }' >"$out/units.list"
fi

start=$SECONDS
run_gatesyn "$top" "$params" "$out" || exit 1
if [ ! -s "$out/netlist.v" ]; then
  echo "synth: FAIL, no netlist in $out"
  exit 1
fi
echo "synth: done in $((SECONDS - start)) s"
unset GW_UNITS

# Build each unit alone where the full run relaxed its clock. Under FLOW-042
# every path is built to the aim of the worst one, so the slack of a unit in
# the full run says little about the unit itself.
if [ "$units" = units ] && grep -q 'FLOW-042' "$out/synth.log"; then
  echo "synth: the clock of the full run was out of reach; building each unit alone"
  export GW_ALONE=1
  while read -r name _ module takes_sets; do
    [ -n "$name" ] || continue
    unit_params=none
    [ "$takes_sets" = yes ] && unit_params="$params"
    echo "synth: unit $name ($module, $unit_params)"
    run_gatesyn "$module" "$unit_params" "$out/alone/$name" || echo "synth: unit $name failed"
  done <<<"$unit_table"
  echo "synth: units done in $((SECONDS - start)) s"
fi
