#!/usr/bin/env bash
# applies each mutant of mutants.tsv to a copy of rtl/ and runs its test
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}/mutants
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
mkdir -p "$build"

run_one() {
  local id=$1 row unit klass file line old new test work log rc verdict
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit klass file line old new test <<<"$row"
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  if ! python3 dv/mutants/apply.py "$work/$file" "$line" "$old" "$new"; then
    verdict="GONE     $id $file:$line (line no longer matches the table)"
  else
    log="$work/test.log"
    timeout "${MUTANT_TIMEOUT:-1200}" make -s "test-$test" RTL_DIR="$work/rtl" BUILD="$work/build" \
      JOBS="${MUTANT_BUILD_JOBS:-2}" >"$log" 2>&1
    rc=$?
    # a kill needs a simulation that was built and then failed
    if ! grep -rqs "Verilator: Built from" "$log" "$work/build" || grep -qE "^make.*\.(o|cpp)\] Error" "$log"; then
      verdict="NOBUILD  $id $file:$line (did not build, not a kill)"
    elif [ "$rc" -eq 124 ]; then
      verdict="TIMEOUT  $id $file:$line (wall-clock time-out, not a kill)"
    elif [ "$rc" -ne 0 ]; then
      verdict="KILLED   $id $file:$line by test-$test"
    elif [ -f "$equivalent" ] && grep -q "^$id	" "$equivalent"; then
      verdict="EQUIVALENT $id $file:$line (proved by $(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$equivalent"))"
    elif [ -f "$waived" ] && grep -q "^$id	" "$waived"; then
      verdict="WAIVED   $id $file:$line ($(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waived"))"
    else
      verdict="SURVIVED $id $file:$line test-$test"
    fi
  fi
  echo "$verdict" | tee "$work/verdict"
}

if [ $# -gt 0 ]; then
  for id in "$@"; do run_one "$id"; done
else
  export -f run_one
  export build table waived equivalent
  awk -F'\t' 'NR > 1 {print $1}' "$table" |
    xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 'run_one {}' >/dev/null
  for id in $(awk -F'\t' 'NR > 1 {print $1}' "$table"); do
    cat "$build/$id/verdict"
  done
fi

killed=$(cat "$build"/*/verdict 2>/dev/null | grep -c '^KILLED')
survived=$(cat "$build"/*/verdict 2>/dev/null | grep -c '^SURVIVED\|^TIMEOUT')
waived_count=$(cat "$build"/*/verdict 2>/dev/null | grep -c '^WAIVED')
equivalent_count=$(cat "$build"/*/verdict 2>/dev/null | grep -c '^EQUIVALENT')
broken=$(cat "$build"/*/verdict 2>/dev/null | grep -c '^NOBUILD\|^GONE')
echo "mutants: $killed killed, $equivalent_count equivalent, $waived_count waived, $survived survived, $broken not built or gone"
[ "$survived" -eq 0 ]
