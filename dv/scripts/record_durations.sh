#!/usr/bin/env bash
# writes the seconds that each test took in a build's logs, for the runner to start the longest first
set -euo pipefail
logs=${1:-${BUILD:-build}/logs}
echo "# test, seconds on 8 cores; written by dv/scripts/record_durations.sh from a make test run"
for file in "$logs"/*.secs; do
  name=$(basename "$file" .secs)
  printf '%s\t%s\n' "$name" "$(cat "$file")"
done | sort -t$'\t' -k2,2nr -k1,1
