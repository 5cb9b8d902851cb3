#!/bin/sh
# ============================================================================
# run_eqy.sh
# Equivalence of a mutant row of the DONE sequence
# ============================================================================
# Usage: formal/eqy/run_eqy.sh <mutant id>, from the repository root.
# Builds the mutated copy of the row's file under build/eqy/<id>, runs eqy
# on the wrapper and exits 0 only when every partition is proved.
set -e
id=$1
root=$(pwd)
work=$root/build/eqy/$id
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(printf '%s' "$row" | cut -f2 | cut -d: -f1)
old=$(printf '%s' "$row" | cut -f4)
new=$(printf '%s' "$row" | cut -f5)
mkdir -p "$work"
python3 - "$file" "$old" "$new" "$work/gate.v" <<'PY'
import sys
path, old, new, out = sys.argv[1:]
lines = open(path).read().splitlines(keepends=True)
hits = [n for n, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    sys.exit("line not found once")
lines[hits[0]] = lines[hits[0]].replace(old, new, 1)
open(out, "w").write("".join(lines))
PY
cp "$file" "$work/gold.v"
sed -e "s#@ROOT@#$root#g" -e "s#@WORK@#$work#g" formal/eqy/gsf_peer_done.eqy > "$work/run.eqy"
cd "$work"
eqy -f -j 4 run.eqy > eqy.log 2>&1 || true
tail -n 3 eqy.log
grep -q "Successfully proved designs equivalent" eqy.log
