#!/usr/bin/env bash
# applies each mutant of mutants.tsv to a copy of rtl/ and runs its test
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}/mutants
mkdir -p "$build"
only=${1:-}
killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit klass file line old new test; do
  [ "$id" = id ] && continue
  [ -n "$only" ] && [ "$only" != "$id" ] && continue
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  target="$work/$file"
  if ! python3 dv/mutants/apply.py "$target" "$line" "$old" "$new"; then
    echo "GONE     $id $file:$line (line no longer matches the table)"
    broken=$((broken + 1))
    continue
  fi
  log="$work/test.log"
  timeout "${MUTANT_TIMEOUT:-900}" make -s "test-$test" RTL_DIR="$work/rtl" BUILD="$work/build" >"$log" 2>&1
  rc=$?
  # a kill needs a simulation that was built and then failed
  if ! grep -rqs "Verilator: Built from" "$log" "$work/build" || grep -qE "^make.*\.(o|cpp)\] Error" "$log"; then
    echo "NOBUILD  $id $file:$line (did not build, not a kill)"
    broken=$((broken + 1))
  elif [ "$rc" -eq 124 ]; then
    echo "TIMEOUT  $id $file:$line (wall-clock time-out, not a kill)"
    survived=$((survived + 1))
  elif [ "$rc" -ne 0 ]; then
    echo "KILLED   $id $file:$line by test-$test"
    killed=$((killed + 1))
  else
    echo "SURVIVED $id $file:$line test-$test"
    survived=$((survived + 1))
  fi
done < dv/mutants/mutants.tsv
echo "mutants: $killed killed, $survived survived, $broken not built or gone"
[ "$survived" -eq 0 ]
