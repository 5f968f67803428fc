#!/usr/bin/env bash
# applies each mutant of mutants.tsv to a copy of rtl/ and runs its test
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
top_build=${BUILD:-build}
build=$top_build/mutants
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
mkdir -p "$build"

# each copy builds under the same relative paths as the tree, so ccache serves what the mutant left unchanged
case $top_build in
  /*) work_build=build top_path=$top_build ;;
  *) work_build=$top_build top_path=$root/$top_build ;;
esac
export CCACHE_DIR=${CCACHE_DIR:-$top_path/ccache}

# the c model does not depend on the rtl, so every copy links the one library
make -s sp-lib BUILD="$top_build" >"$build/sp-lib.log" 2>&1 || { cat "$build/sp-lib.log"; exit 1; }
shared_lib=$top_path/sp/libsp_model.a

# a row whose test ran on a model that make test shared rebuilds that whole model in its copy, so it
# starts first and compiles with more jobs
heavy_jobs=${MUTANT_HEAVY_JOBS:-$(( $(nproc) >= 8 ? $(nproc) / 4 : 1 ))}
prerequisites=$top_build/logs/prerequisites.tsv
heavy=""
if [ -f "$prerequisites" ]; then
  heavy=$(cut -f2 "$prerequisites" | sort | uniq -c | awk '$1 > 1 {print $2}' | grep -v 'libsp_model\.a$' |
    awk 'NR == FNR {model[$1] = 1; next} ($2 in model) {sub(/^test-/, "", $1); print $1}' - FS='\t' "$prerequisites" |
    sort -u | tr '\n' ' ')
fi

run_one() {
  local id=$1 row unit klass file line old new test work log rc verdict
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ unit klass file line old new test <<<"$row"
  work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  for item in Makefile dv sw; do ln -s "$root/$item" "$work/$item"; done
  # the unit harnesses log into the folder that the library rule would have made
  mkdir -p "$work/$work_build/sp"
  if ! python3 dv/mutants/apply.py "$work/$file" "$line" "$old" "$new"; then
    verdict="GONE     $id $file:$line (line no longer matches the table)"
  else
    log="$(cd "$work" && pwd)/test.log"
    TIMEFORMAT='%R %U %S'
    { time (cd "$work" && timeout "${MUTANT_TIMEOUT:-1200}" make -s "test-$test" BUILD="$work_build" \
      SP_LIB="$shared_lib" JOBS="$(case " $heavy " in *" $test "*) echo "$heavy_jobs" ;; *) echo "${MUTANT_BUILD_JOBS:-1}" ;; esac)" \
      >"$log" 2>&1); } 2>"$work/time.raw"
    rc=$?
    # wall, cpu and verilator build seconds of the row
    printf '%s\t%s\t%s\n' "$id" "$(awk '{printf "%d\t%d", $1 + 0.5, $2 + $3 + 0.5}' "$work/time.raw")" \
      "$(sed -n 's/.*Walltime.*bld=\([0-9.]*\).*/\1/p' "$log" | awk '{s += $1} END {printf "%d", s + 0.5}')" \
      >"$work/time"
    # a kill needs a simulation that was built and then failed
    if ! grep -rqs "Verilator: Built from" "$log" "$work/$work_build" ||
      grep -qE "^make.*\.(o|cpp)\] Error" "$log"; then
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
  ids="$*"
  for id in $ids; do run_one "$id" >/dev/null; done
else
  ids=$(awk -F'\t' 'NR > 1 {print $1}' "$table")
  export -f run_one
  export root build work_build shared_lib table waived equivalent heavy heavy_jobs
  rm -f "$build"/*/verdict "$build"/*/time
  echo "load average at start: $(cut -d' ' -f1-3 /proc/loadavg 2>/dev/null)" >&2
  # rows that rebuild a shared model, then the slowest tests, by the durations that make test left behind
  awk -F'\t' 'NR > 1 {print $1 "\t" $8}' "$table" |
    while IFS=$'\t' read -r id test; do
      case " $heavy " in *" $test "*) rank=1 ;; *) rank=0 ;; esac
      printf '%s\t%s\t%s\n' "$rank" "$(cat "$top_build/logs/$test.secs" 2>/dev/null || echo 0)" "$id"
    done | sort -t$'\t' -k1,1nr -k2,2nr -k3,3 | cut -f3 |
    xargs -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_one {}' >/dev/null
fi

verdicts=$(for id in $ids; do
  cat "$build/$id/verdict" 2>/dev/null || echo "NOBUILD  $id (no verdict, the run did not finish)"
done)
echo "$verdicts"
for id in $ids; do cat "$build/$id/time" 2>/dev/null; done >"$build/times.tsv"

echo "load average at end: $(cut -d' ' -f1-3 /proc/loadavg 2>/dev/null)" >&2
killed=$(grep -c '^KILLED' <<<"$verdicts")
survived=$(grep -c '^SURVIVED\|^TIMEOUT' <<<"$verdicts")
waived_count=$(grep -c '^WAIVED' <<<"$verdicts")
equivalent_count=$(grep -c '^EQUIVALENT' <<<"$verdicts")
broken=$(grep -c '^NOBUILD\|^GONE' <<<"$verdicts")
echo "mutants: $killed killed, $equivalent_count equivalent, $waived_count waived, $survived survived, $broken not built or gone"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
