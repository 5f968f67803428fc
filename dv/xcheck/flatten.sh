#!/usr/bin/env bash
# prints the source files of a verilator file list, following -F lists relative to their own folder
set -euo pipefail

flatten() {
  local list=$1 folder first second
  folder=$(dirname "$list")
  test -f "$list" || { echo "missing file list $list" >&2; exit 1; }
  while read -r first second; do
    case $first in
      '' | '//'*) ;;
      -F) flatten "$folder/$second" ;;
      -*) echo "unexpected option $first in $list" >&2; exit 1 ;;
      *) echo "$folder/$first" ;;
    esac
  done <"$list"
}

for list in "$@"; do flatten "$list"; done
