#!/usr/bin/env bash
# eqy proof that mutant M60 leaves the ports of slp_rdo_mem_wr unchanged; run from the
# repository root with an optional work folder (default build/equiv/M60)
# The row's record in dv/mutants/equiv/proved.tsv is deleted first and written back
# only when eqy passes, with the digest of the sources taken before the run.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
work=$(realpath -m "${1:-$root/build/equiv/M60}")
id=M60

record=$root/dv/mutants/equiv/proved.tsv

digest=$(cd "$root" && dv/mutants/equiv/digest.sh "$id")
grep -v "^$id"$'\t' "$record" > "$record.new" || true
mv "$record.new" "$record"

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for side in gold gate; do
  grep -v '^\s*$' "$here/sources" | (cd "$root" && xargs cp -t "$work/$side/")
done
cp "$here/M60.eqy" "$work/"

# the gate is the mutant row of the table, applied as the mutant runner applies it
python3 - "$root/dv/mutants/mutants.tsv" "$id" "$work/gate" <<'PY'
import csv, os, sys
table, ident, gate = sys.argv[1:]
rows = [r for r in csv.DictReader(open(table), delimiter="\t") if r["id"] == ident]
if len(rows) != 1:
    sys.exit(f"{ident}: not in the table")
row = rows[0]
path = os.path.join(gate, os.path.basename(row["file"]))
lines = open(path).read().split("\n")
at = int(row["line"]) - 1
if lines[at].strip() != row["old"]:
    sys.exit(f"{ident}: line {row['line']} of {row['file']} no longer reads as drawn")
lines[at] = lines[at][: len(lines[at]) - len(lines[at].lstrip())] + row["new"]
open(path, "w").write("\n".join(lines))
PY
if cmp -s "$work/gold/slp_rdo_mem_wr.sv" "$work/gate/slp_rdo_mem_wr.sv"; then
  echo "$id: the mutant was not applied"
  exit 1
fi

cd "$work"
eqy -f -j "${EQY_JOBS:-2}" M60.eqy > eqy.log 2>&1 || true
result=$(tail -1 eqy.log)
echo "$result"

grep -q "DONE (PASS" eqy.log
printf '%s\t%s\t%s\t%s\n' "$id" "$digest" "$(date -u +%F)" "$result" >> "$record"
