#!/usr/bin/env bash
# proves a surviving mutant equivalent to the original module with eqy
set -eu
cd "$(dirname "$0")/../.."
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "no mutant $id"; exit 2; }
IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
module=$(basename "$file" .v)
work=${BUILD:-build}/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.v"
cp "$file" "$work/gate.v"
python3 dv/mutants/apply.py "$work/gate.v" "$line" "$old" "$new"
include=$(pwd)/rtl
cat >"$work/$id.eqy" <<EQY
[gold]
read_verilog -sv -I$include gold.v
prep -top $module

[gate]
read_verilog -sv -I$include gate.v
prep -top $module

[strategy sby]
use sby
depth 4
engine smtbmc yices
EQY
cd "$work"
TMPDIR=/tmp eqy -j "${EQY_JOBS:-4}" -f "$id.eqy" >eqy.log 2>&1 || true
if grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "EQUIVALENT $id $file:$line"
else
  echo "NOT PROVED $id $file:$line (see $work/eqy.log)"
  exit 1
fi
