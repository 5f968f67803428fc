#!/usr/bin/env bash
# proves a surviving mutant equivalent with yosys equiv, with the named
# submodules of the mutated module read as shared black boxes
set -eu
cd "$(dirname "$0")/../.."
id=$1
shift
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "no mutant $id"; exit 2; }
IFS=$'\t' read -r _ _ _ file line old new _ <<<"$row"
module=$(basename "$file" .v)
work=${BUILD:-build}/mutants/equiv_lib/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.v"
cp "$file" "$work/gate.v"
python3 dv/mutants/apply.py "$work/gate.v" "$line" "$old" "$new"
sed -i "s/^module $module\b/module gold/" "$work/gold.v"
sed -i "s/^module $module\b/module gate/" "$work/gate.v"
include=$(pwd)/rtl
libs=""
for sub in "$@"; do libs="$libs $include/$sub.v"; done
TMPDIR=/tmp yosys -p "read_verilog -lib -sv -I$include $libs; read_verilog -sv -I$include $work/gold.v $work/gate.v; proc; opt_clean; equiv_make gold gate equiv; hierarchy -top equiv; equiv_simple -seq 2; equiv_induct; equiv_status -assert" >"$work/yosys.log" 2>&1 || true
if grep -q "Equivalence successfully proven" "$work/yosys.log"; then
  echo "EQUIVALENT $id $file:$line"
else
  echo "NOT PROVED $id $file:$line (see $work/yosys.log)"
  exit 1
fi
