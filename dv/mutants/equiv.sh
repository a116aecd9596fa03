#!/usr/bin/env bash
# Equivalence proof of one mutation row with eqy
# Usage: dv/mutants/equiv.sh ROW OUTDIR
set -euo pipefail

row="$1"
out="$2/row$row"
here=$(dirname "$0")
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"

# Copy the RTL twice and apply the row to the gate copy
cp -r rtl "$out/gold/"
cp -r rtl "$out/gate/"
python3 - "$row" "$out/gate" <<'PY'
import sys
sys.path.insert(0, "dv/mutants")
import mutate
row = [r for r in mutate.read_table() if r["id"] == sys.argv[1]][0]
if not mutate.apply(row, sys.argv[2]):
    sys.exit(f"row {sys.argv[1]}: its line is gone")
print(f"equiv: row {row['id']} applied to {row['file']}")
PY

# Prove the gate copy equal to the gold copy
cp "$here/equiv/row$row.eqy" "$out/"
cd "$out"
if eqy -f "row$row.eqy" >eqy.log 2>&1 && grep -q "DONE (PASS" eqy.log; then
  echo "equiv: row $row proved equivalent"
else
  echo "equiv: row $row not proved, see $out/eqy.log"
  exit 1
fi
