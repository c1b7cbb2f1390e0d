#!/usr/bin/env bash
# ============================================================================
# eqy.sh : equivalence proof of one mutant row against its module
# ============================================================================
# Usage: eqy.sh id. The row's file is read twice, unchanged as gold and with
# the row applied as gate, and eqy compares the module of that file (one
# module per file) at its own ports. A proof at the module ports also holds
# at the top. A failed or undecided partition fails the run.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
id=${1:?usage: eqy.sh id}
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -z "$row" ] && { echo "eqy: no row $id"; exit 1; }
IFS=$'\t' read -r _ where _ _ old new _ <<< "$row"
file=${where%%:*}
line=${where##*:}
module=$(basename "$file" .v)
work=build/eqy/$id
rm -rf "$work"
mkdir -p "$work"

# Gate copy with the row on the nearest line holding the old text
cp "$file" "$work/gold.v"
target=$(grep -nF -- "$old" "$file" | cut -d: -f1 |
  awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
[ -z "$target" ] && { echo "eqy: row $id does not apply"; exit 1; }
OLD=$old NEW=$new awk -v t="$target" 'NR == t {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
  { print }' "$file" > "$work/gate.v"
cmp -s "$work/gold.v" "$work/gate.v" && { echo "eqy: row $id changes nothing"; exit 1; }

cat > "$work/row.eqy" <<CFG
[gold]
read_verilog -I $PWD/rtl/include gold.v
prep -top $module

[gate]
read_verilog -I $PWD/rtl/include gate.v
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc yices
CFG

# Partitions run in parallel, EQY_JOBS at a time
(cd "$work" && eqy -j "${EQY_JOBS:-2}" -f row.eqy > eqy.log 2>&1)
rc=$?
proved=$(grep -c 'Proved equivalence of partition' "$work/eqy.log")
total=$(wc -l < "$work/row/partition.list" 2>/dev/null || echo 0)
if [ $rc -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "mutant $id: equivalent, $proved of $total partitions proved ($module)"
  exit 0
fi
echo "mutant $id: not proved, $proved of $total partitions proved, see $work/eqy.log"
exit 1
