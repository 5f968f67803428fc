#!/usr/bin/env bash
# runs the named make test targets in parallel and prints the closing count
set -u
build=${BUILD:-build}
logs="$build/logs"
known_file=dv/known_issues.txt
cores=${JOBS:-$(nproc)}
jobs=${TEST_JOBS:-$cores}
build_jobs=${TEST_BUILD_JOBS:-$(( cores >= 4 ? 2 : 1 ))}
durations=dv/scripts/durations.tsv
# a test expected to take this long builds with every core, because it finishes last otherwise
long_secs=${TEST_LONG_SECS:-200}
mkdir -p "$logs"
rm -f "$logs"/*.status "$logs"/model.* "$logs/times.tsv"
echo "load average at start: $(cut -d' ' -f1-3 /proc/loadavg 2>/dev/null)"

# built prerequisites that two or more tests need are shared models, built once up front
# shellcheck disable=SC2016
reachable='
  function walk(node, parts, count, i) {
    if (node in seen) return
    seen[node] = 1
    count = split(deps[node], parts, " ")
    for (i = 1; i <= count; i++) walk(parts[i])
  }
  /^# Not a target/ { skip = 1; next }
  /^$/ { current = ""; skip = 0; next }
  /^\t/ { if (current != "") recipe[current] = 1; next }
  /^[^#\t ][^:=]*:([^=]|$)/ && !skip {
    current = $0; sub(/:.*/, "", current)
    line = $0; sub(/^[^:]*:/, "", line); gsub(/\|/, " ", line)
    deps[current] = deps[current] " " line
  }
  END {
    count = split(list, tests, " ")
    for (t = 1; t <= count; t++) {
      split("", seen)
      walk(tests[t])
      for (node in seen) {
        if (node != tests[t] && node in recipe) print tests[t] "\t" node
      }
    }
  }'
make -pnq "${@/#/test-}" >"$logs/database.txt" 2>/dev/null
awk -v list="${*/#/test-}" "$reachable" "$logs/database.txt" >"$logs/prerequisites.tsv"

shared=$(cut -f2 "$logs/prerequisites.tsv" | sort | uniq -c | sort -k1,1nr -k2 | awk '$1 > 1 {print $2}' |
  tr '\n' ' ')

# a shared model that needs another waits for it, so that no two builds write the same files
awk -v list="$shared" "$reachable" "$logs/database.txt" |
  awk -F'\t' -v list=" $shared " 'index(list, " " $2 " ") > 0' >"$logs/model_prerequisites.tsv"
rm -f "$logs/database.txt"
skip_args=()
for model in $shared; do skip_args+=(-o "$model"); done

models_of() {
  local model
  for model in $(awk -F'\t' -v t="test-$1" '$1 == t {print $2}' "$build/logs/prerequisites.tsv"); do
    case " $shared " in *" $model "*) echo "$model" ;; esac
  done
}

done_file() {
  echo "$build/logs/model.$(echo "$1" | tr '/' '_').done"
}

# expected seconds of a test: the previous run in this build folder, else the committed table
expected() {
  local secs
  secs=$(cat "$logs/$1.secs" 2>/dev/null ||
    awk -F'\t' -v name="$1" '$1 == name {print $2}' "$durations" 2>/dev/null)
  echo "${secs:-0}"
}

# tests that need no model first, the others in the order their models are built, each group
# longest first
order=$(for name in "$@"; do
  secs=$(expected "$name")
  rank=0
  index=0
  for model in $shared; do
    index=$((index + 1))
    case " $(models_of "$name" | tr '\n' ' ') " in *" $model "*) rank=$index ;; esac
  done
  printf '%s\t%s\t%s\n' "$rank" "$secs" "$name"
done | sort -t$'\t' -k1,1n -k2,2nr | cut -f3)

# wall and cpu seconds of a command into a file, its status returned
timed() {
  local out=$1 status
  shift
  local TIMEFORMAT='%R %U %S'
  { time "$@" 2>&1; } 2>"$out.tmp"
  status=$?
  awk '{printf "%d\t%d\n", $1 + 0.5, $2 + $3 + 0.5}' "$out.tmp" >"$out"
  rm -f "$out.tmp"
  return $status
}

# shared models two at a time (one below four cores), each with every core, while the tests that need
# none start; a model whose prerequisites are shared models starts when those are done
lanes=${MODEL_LANES:-$(( cores >= 4 ? 2 : 1 ))}

build_model() {
  local model=$1 stem
  stem=$(echo "$model" | tr '/' '_')
  if timed "$logs/model.$stem.time" make -s JOBS="$cores" "$model" >"$logs/model.$stem.log"; then
    echo ok >"$(done_file "$model")"
  else
    echo fail >"$(done_file "$model")"
  fi
  printf 'model\t%s\t%s\n' "$model" "$(cat "$logs/model.$stem.time")" >>"$logs/times.tsv"
}

(
  pending=$shared
  running=()
  while [ -n "${pending// /}" ]; do
    alive=()
    for pid in "${running[@]}"; do
      kill -0 "$pid" 2>/dev/null && alive+=("$pid")
    done
    running=("${alive[@]}")
    waiting=""
    for model in $pending; do
      ready=yes
      for needed in $(awk -F'\t' -v m="$model" '$1 == m {print $2}' "$logs/model_prerequisites.tsv"); do
        [ -f "$(done_file "$needed")" ] || ready=no
      done
      if [ "$ready" = yes ] && [ "${#running[@]}" -lt "$lanes" ]; then
        build_model "$model" &
        running+=("$!")
      else
        waiting="$waiting $model"
      fi
    done
    pending=$waiting
    [ -n "${pending// /}" ] && sleep 2
  done
  wait
) &

run_one() {
  local name=$1 log="$build/logs/$1.log" start status listed secs build_secs cause=run verdict
  start=$(date +%s)
  status=run
  for model in $(models_of "$name"); do
    while [ ! -f "$(done_file "$model")" ]; do sleep 1; done
    if [ "$(cat "$(done_file "$model")")" != ok ]; then
      echo "shared model $model failed to build, see $build/logs/model.$(echo "$model" | tr '/' '_').log" >"$log"
      tail -n 20 "$build/logs/model.$(echo "$model" | tr '/' '_').log" >>"$log"
      status=fail
      cause=model
    fi
  done
  if [ "$status" = fail ]; then
    :
  elif timed "$build/logs/$name.time" timeout "${TEST_TIMEOUT:-1800}" make -s "test-$name" "${skip_args[@]}" \
    JOBS="$(case " $long_tests " in *" $name "*) echo "$cores" ;; *) echo "$build_jobs" ;; esac)" \
    >"$log"; then
    status=pass
  else
    [ $? -eq 124 ] && cause=timeout
    status=fail
  fi
  secs=$(( $(date +%s) - start ))
  echo "$secs" >"$build/logs/$name.secs"
  # verilator reports its own build time, the rest of the test is simulation and checks
  build_secs=$(sed -n 's/.*Walltime.*bld=\([0-9.]*\).*/\1/p' "$log" | awk '{s += $1} END {printf "%d", s + 0.5}')
  printf 'test\t%s\t%s\t%s\n' "$name" "$(cat "$build/logs/$name.time" 2>/dev/null || printf '%s\t0' "$secs")" \
    "$build_secs" >>"$build/logs/times.tsv"
  listed=no
  if [ -f "$known_file" ] && grep -q "^$name[[:space:]]" "$known_file"; then
    listed=yes
  fi
  if [ "$status" = pass ] && [ "$listed" = no ]; then
    echo pass >"$build/logs/$name.status"
    echo "PASS  $name (${secs}s)"
  elif [ "$status" = pass ]; then
    echo fixed >"$build/logs/$name.status"
    echo "PASS  $name (${secs}s), listed as a known issue: remove its rows from $known_file"
  elif [ "$listed" = yes ] && [ "$cause" = timeout ]; then
    echo fail >"$build/logs/$name.status"
    printf 'FAIL  %s (%ss), listed in %s, but stopped after TEST_TIMEOUT (%ss)\n%s\n' "$name" "$secs" \
      "$known_file" "${TEST_TIMEOUT:-1800}" "$(tail -n 20 "$log" | sed 's/^/      /')"
  elif [ "$listed" = yes ] && [ "$cause" = model ]; then
    echo fail >"$build/logs/$name.status"
    printf 'FAIL  %s (%ss), listed in %s, but a shared model failed to build\n%s\n' "$name" "$secs" \
      "$known_file" "$(tail -n 20 "$log" | sed 's/^/      /')"
  elif [ "$listed" = yes ] &&
    verdict=$(python3 dv/scripts/known_failure.py --list "$known_file" --test "$name" --log "$log" 2>&1); then
    echo known >"$build/logs/$name.status"
    printf 'KNOWN %s (%ss), fails with only the failure lines allowed in %s\n%s\n' "$name" "$secs" \
      "$known_file" "$(echo "$verdict" | sed 's/^/      /')"
  elif [ "$listed" = yes ]; then
    echo fail >"$build/logs/$name.status"
    printf 'FAIL  %s (%ss), listed in %s, but does not fail as listed\n%s\n%s\n' "$name" "$secs" \
      "$known_file" "$(echo "$verdict" | sed 's/^/      /')" "$(tail -n 20 "$log" | sed 's/^/      /')"
  else
    echo fail >"$build/logs/$name.status"
    printf 'FAIL  %s (%ss)\n%s\n' "$name" "$secs" "$(tail -n 20 "$log" | sed 's/^/      /')"
  fi
}

long_tests=$(for name in "$@"; do
  [ "$(expected "$name")" -ge "$long_secs" ] && echo "$name"
done | tr '\n' ' ')

export -f run_one models_of done_file timed
export build known_file shared build_jobs cores long_tests
export skip_args_text="${skip_args[*]}"
echo "$order" | grep -v '^$' |
  xargs -P "$jobs" -I{} bash -c 'skip_args=($skip_args_text); run_one {}'
wait

passed=0
failed=0
known=0
for name in "$@"; do
  case $(cat "$logs/$name.status" 2>/dev/null) in
    pass | fixed) passed=$((passed + 1)) ;;
    known) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "load average at end: $(cut -d' ' -f1-3 /proc/loadavg 2>/dev/null)"
echo "$known known failures listed in $known_file"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
