#!/usr/bin/env bash
# Lint of the whole design
# Usage: tools/elab.sh TOP FILELIST OUTDIR
set -uo pipefail

top="$1"
filelist="$2"
out="$3"
gatesyn="${GATESYN:-gatesyn}"
macro_list="rtl/common/macro_models.f"

echo "elab: checking $top from $filelist"
for file in "$filelist" "$macro_list"; do
  if [ ! -f "$file" ]; then
    echo "elab: FAIL, $file is missing"
    exit 1
  fi
done
if ! command -v "$gatesyn" >/dev/null; then
  echo "elab: FAIL, $gatesyn is not installed"
  exit 1
fi

# Check that every file named in the lists is present
missing=0
while read -r list; do
  if [ ! -f "$list" ]; then
    echo "elab: missing file list $list"
    missing=1
    continue
  fi
  while read -r word; do
    case "$word" in
      "" | "#"* | "//"* | +* | -*) ;;
      *) if [ ! -f "$word" ]; then
        echo "elab: missing source $word (named in $list)"
        missing=1
      fi ;;
    esac
  done <"$list"
done < <(tools/filelists.sh "$filelist")
if [ "$missing" -ne 0 ]; then
  echo "elab: FAIL, sources are missing"
  exit 1
fi

# Declare each macro from its model and keep it a black box
macro_args=()
while read -r model; do
  macro_args+=(--ours "$model" --blackbox "$(basename "$model" .sv)")
done < <(grep -v '^\s*\(#\|//\|$\)' "$macro_list")

mkdir -p "$out"
rm -f "$out/lint.run.json"
"$gatesyn" --run-record "$out/lint.run.json" lint --top "$top" \
  --rules chip --no-latches --clock i_clk --reset i_rst_n \
  --lists "$out/" "${macro_args[@]}" -f "$filelist" 2>&1 | tee "$out/lint.log"
status=${PIPESTATUS[0]}

verdict=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1])).get("end","none"))' \
  "$out/lint.run.json" 2>/dev/null || echo none)
if [ "$status" -ne 0 ] || [ "$verdict" != pass ]; then
  echo "elab: FAIL (exit $status, verdict $verdict, log $out/lint.log)"
  exit 1
fi
echo "elab: PASS, no latch, loop, undriven or multiply driven net in $top"
