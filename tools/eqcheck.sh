#!/usr/bin/env bash
# Equivalence of a netlist and its RTL
# Usage: tools/eqcheck.sh TOP FILELIST PARAMS NETLIST STAGES OUTDIR
set -uo pipefail

top="$1"
filelist="$2"
params="$3"
netlist="$4"
stages="$5"
out="$6"
gatesyn="${GATESYN:-gatesyn}"
eqcheck="${EQCHECK:-eqcheck}"

finish() {
  echo "$1" >"$out/eqcheck.rc"
  if [ "$1" -eq 0 ]; then
    echo "eqcheck: PASS, $top netlist equals the RTL (golden_x: $golden_x)"
  else
    echo "eqcheck: FAIL (exit $1) $2"
  fi
  exit "$1"
}

# Keep the inputs one folder below the working folder, which eqcheck needs
golden_x=free
rm -rf "$out"
mkdir -p "$out/in" "$out/out"
out="$(cd "$out" && pwd -P)"
echo "eqcheck: $top netlist $netlist"
command -v "$eqcheck" >/dev/null || finish 5 "$eqcheck is not installed"
[ -s "$netlist" ] || finish 5 "netlist $netlist is missing"
[ -d "$stages" ] || finish 5 "stages $stages are missing"
# shellcheck source=tools/asap7.sh
source tools/asap7.sh || finish 5 "the ASAP7 platform is not complete"

# Write the reference from the RTL
param_args=()
for word in $params; do
  [ "$word" = none ] || param_args+=(-G "$word")
done
lib_args=()
for lib in $GW_LIBS; do
  lib_args+=(--lib "$lib")
done
"$gatesyn" ref --top "$top" "${param_args[@]}" "${lib_args[@]}" --ignore-assertions \
  -o "$out/in/ref.v" --findings "$out/in/ref.findings" -f "$filelist" \
  >"$out/ref.log" 2>&1 || finish 4 "the reference could not be written (log $out/ref.log)"

# Take the netlist without its physical-only cells, and the stages of its synthesis
grep -v -E '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]* ' "$netlist" >"$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# Let unknown values of the RTL match anything only where the reference has them
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/ref.findings"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds x, undriven or full_case values, so golden_x is dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/ref.findings" | head -n 20
fi

libs=$(printf "'%s', " $GW_LIBS)
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
report_json: 'out/report.json'
log_file: 'out/eqcheck.log'
budget_wall_s: ${EQCHECK_WALL_S:-3600}
threads: ${TOOL_THREADS:-2}
JOB

# Run the proof; only exit 0 passes, and 2 (no answer) fails like 1
start=$SECONDS
(cd "$out" && "$eqcheck" --config job.yaml) >"$out/eqcheck.out" 2>&1
status=$?
tail -n 5 "$out/eqcheck.out"
echo "eqcheck: ran for $((SECONDS - start)) s"
finish "$status" "(log $out/eqcheck.out)"
