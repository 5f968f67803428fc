#!/usr/bin/env bash
# runs each named make test target, logs it and prints the closing count
set -u
build=${BUILD:-build}
mkdir -p "$build/logs"
known_file=dv/known_issues.txt
passed=0
failed=0
known=0
fixed=0
for name in "$@"; do
  log="$build/logs/$name.log"
  start=$(date +%s)
  if timeout "${TEST_TIMEOUT:-1800}" make -s "test-$name" >"$log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  secs=$(( $(date +%s) - start ))
  listed=no
  if [ -f "$known_file" ] && grep -q "^$name[[:space:]]" "$known_file"; then
    listed=yes
  fi
  if [ "$status" = pass ] && [ "$listed" = no ]; then
    passed=$((passed + 1)); echo "PASS  $name (${secs}s)"
  elif [ "$status" = pass ]; then
    passed=$((passed + 1)); fixed=$((fixed + 1))
    echo "PASS  $name (${secs}s), listed as a known issue: remove it from $known_file"
  elif [ "$listed" = yes ]; then
    known=$((known + 1)); echo "KNOWN $name (${secs}s), fails as listed in $known_file"
    tail -n 5 "$log" | sed 's/^/      /'
  else
    failed=$((failed + 1)); echo "FAIL  $name (${secs}s)"
    tail -n 20 "$log" | sed 's/^/      /'
  fi
done
echo "$known known failures listed in $known_file"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
