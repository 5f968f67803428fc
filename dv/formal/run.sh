#!/usr/bin/env bash
# runs every proof of dv/formal, prints one PASS, KNOWN or FAIL line each and the closing count
set -u
build=${BUILD:-build}/formal
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-540}
here=$(cd "$(dirname "$0")" && pwd)
known_file=$here/../known_issues.txt
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

if ! command -v sby >/dev/null 2>&1; then
  echo "FAIL formal: sby is not on PATH"
  exit 1
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build"/*.result
mapfile -t proofs < <(cd "$here" && ls ./*.sby | sed 's#^\./##; s#\.sby$##' | sort)
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "FAIL formal: no proofs found"
  exit 1
fi

prove() {
  local name=$1 start end status listed note
  start=$(date +%s)
  rm -rf "$build/$name"
  (cd "$here" && timeout "$limit" sby -f "$name.sby" -d "$build/$name" >"$build/$name.log" 2>&1)
  end=$(date +%s)
  # only a run that finishes with sby's own pass counts, and only a counterexample can be known
  listed=no
  if [ -f "$known_file" ] && grep -q "^formal:$name[[:space:]]" "$known_file"; then
    listed=yes
  fi
  if grep -q 'DONE (PASS, rc=0)' "$build/$name.log"; then
    status=PASS
    [ "$listed" = no ] || note=", listed as a known issue: remove it"
  elif [ "$listed" = yes ] && grep -q 'DONE (FAIL, rc=2)' "$build/$name.log"; then
    status=KNOWN
    note=", fails as listed"
  else
    status=FAIL
  fi
  printf '%s %s %ds%s\n' "$status" "$name" $((end - start)) "${note:-}" >"$build/$name.result"
}
export -f prove
export build here limit known_file

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove "$1"' _ {}

pass=0
fail=0
known=0
for name in "${proofs[@]}"; do
  if [ -f "$build/$name.result" ]; then
    line=$(cat "$build/$name.result")
  else
    line="FAIL $name no result"
  fi
  echo "$line"
  case $line in
    PASS*) pass=$((pass + 1)) ;;
    KNOWN*)
      known=$((known + 1))
      grep -E 'failed assertion' "$build/$name.log" 2>/dev/null | tail -3 | sed 's/^/    /'
      ;;
    *)
      fail=$((fail + 1))
      grep -E 'summary|ERROR|Assert failed' "$build/$name.log" 2>/dev/null | tail -5 | sed 's/^/    /'
      ;;
  esac
done
echo "formal: $pass passed, $known known, $fail failed of ${#proofs[@]}"
[ "$fail" -eq 0 ]
