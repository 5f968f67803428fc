#!/usr/bin/env bash
# plants one fault in a copy of the rtl and runs one proof on the copy
# usage: fault.sh proof rtl/file.v 'old text' 'new text'
set -eu
proof=$1
file=$2
old=$3
new=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mktemp -d -t wrc_fault.XXXXXX)
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

mkdir -p "$work/dv"
cp -r "$root/rtl" "$work/rtl"
cp -r "$root/dv/formal" "$work/dv/formal"
python3 - "$work/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"fault text found {text.count(old)} times in {path}")
open(path, "w").write(text.replace(old, new))
PY

cd "$work/dv/formal"
timeout "${FORMAL_TIMEOUT:-600}" sby -f "$proof.sby" -d "$work/run" >"$work/run.log" 2>&1 || true
if grep -q 'DONE (PASS, rc=0)' "$work/run.log"; then
  echo "SURVIVED $proof: $file '$old' -> '$new'"
  rc=1
elif grep -qE 'DONE \(FAIL|returned FAIL' "$work/run.log"; then
  echo "CAUGHT $proof: $file '$old' -> '$new'"
  grep -E 'failed assertion|Assert failed' "$work/run.log" | head -3 | sed 's/^/    /'
  rc=0
else
  echo "ERROR $proof: no verdict, see $work/run.log"
  rc=2
fi
[ "$rc" -ne 0 ] || rm -rf "$work"
exit "$rc"
