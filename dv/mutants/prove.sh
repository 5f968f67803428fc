#!/usr/bin/env bash
# reruns every proof listed in equivalent.tsv
set -u
cd "$(dirname "$0")/../.."
failed=0
proved=0
while IFS=$'\t' read -r id tool command _; do
  [ "$id" = "id" ] && continue
  if bash -c "$command"; then
    proved=$((proved + 1))
  else
    echo "FAIL proof of $id ($tool): $command"
    failed=$((failed + 1))
  fi
done <dv/mutants/equivalent.tsv
echo "mutant proofs: $proved proved, $failed failed"
[ "$failed" -eq 0 ] && [ "$proved" -gt 0 ]
