#!/usr/bin/env bash
# Runs the tests listed in dv/**/tests.list with the simulator command in SIM_CMD.
# Usage: run_tests.sh [GLOB]
#        run_tests.sh --one NAME [--tree DIR] [--log FILE]
#        run_tests.sh --names
# A line is: name file-list top seed [plusargs...] [randinit=MODULE]
# A test passes when the simulator exits 0 and its log ends with TEST PASSED.
# With globs (one argument, separated by spaces), every matching row runs, up to TEST_JOBS at once. Tests listed
# in doc/known_issues.rst as "- ``name``: reason" are run and reported, but
# do not fail the run. With --one, the single row NAME runs in DIR (a copy of
# the sources, by default this tree), the last line printed is pass, fail or
# timeout, and the exit status is 0, 1 or 2 (3 for a name in no tests.list).
# --names prints the name of every row.
set -u
cd "$(dirname "$0")/.."

one=""
tree="."
one_log=""
names_only=0
while [ $# -gt 0 ]; do
  case "$1" in
    --one)   one=$2; shift 2 ;;
    --tree)  tree=$2; shift 2 ;;
    --log)   one_log=$2; shift 2 ;;
    --names) names_only=1; shift ;;
    -*)      echo "run_tests.sh: unknown option $1" >&2; exit 3 ;;
    *)       break ;;
  esac
done
filter="${1:-}"
read -ra globs <<<"$filter"

# every row of the tests.list files: name file-list top seed args
list_rows() {
  local name flist top seed args
  while read -r name flist top seed args; do
    [ -z "$name" ] && continue
    case "$name" in \#*) continue ;; esac
    echo "$name $flist $top $seed $args"
  done < <(cat $(find dv -name tests.list | sort))
}

if [ $names_only -eq 1 ]; then
  list_rows | cut -d' ' -f1
  exit 0
fi

: "${SIM_CMD:?SIM_CMD is not set}"

# One test in a source tree: writes the log and prints pass, fail or timeout
# with the exit code and seconds.
run_one() {
  local dir=$1 log=$2 flist=$3 top=$4 seed=$5 args=$6
  local opts=() arg expanded start rc result
  # randinit=MODULE starts MODULE from a random state; SIM_RANDINIT gives the
  # simulator's own options for it, with {seed} and {module} filled in here
  for arg in $args; do
    case "$arg" in
      randinit=*)
        : "${SIM_RANDINIT:?SIM_RANDINIT is not set}"
        expanded=${SIM_RANDINIT//\{seed\}/$seed}
        expanded=${expanded//\{module\}/${arg#randinit=}}
        opts+=($expanded) ;;
      *) opts+=("$arg") ;;
    esac
  done
  start=$(date +%s)
  echo "$SIM_CMD -f $flist --top $top --seed $seed ${opts[*]}" >"$log"
  # wall and CPU seconds go to a file beside the log
  local TIMEFORMAT='%R %U %S'
  { time { (cd "$dir" && timeout "${TEST_TIMEOUT:-600}" $SIM_CMD -f "$flist" --top "$top" \
    --seed "$seed" "${opts[@]}" </dev/null) >>"$log" 2>&1; }; } 2>"${log%.log}.time"
  rc=$?
  if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q '^TEST PASSED'; then
    result=pass
  elif [ $rc -eq 124 ]; then
    result=timeout
  else
    result=fail
  fi
  echo "$result $rc $(( $(date +%s) - start ))"
}

# one named row, in a tree of its own
if [ -n "$one" ]; then
  read -r name flist top seed args < <(list_rows | awk -v name="$one" '$1 == name' | head -n 1)
  if [ -z "${name:-}" ]; then
    echo "run_tests.sh: $one is in no tests.list" >&2
    exit 3
  fi
  [ -n "$one_log" ] || one_log="${BUILD_DIR:-build}/tests/$one.log"
  mkdir -p "$(dirname "$one_log")"
  one_log=$(realpath -m "$one_log")
  read -r result rc secs < <(run_one "$tree" "$one_log" "$flist" "$top" "$seed" "$args")
  echo "$result $one (${secs}s) $one_log"
  case "$result" in
    pass)    exit 0 ;;
    timeout) exit 2 ;;
    *)       exit 1 ;;
  esac
fi

build="${BUILD_DIR:-build}/tests"
jobs="${TEST_JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}"
mkdir -p "$build"
rm -f "$build"/*.result "$build"/*.time
known=$(sed -n 's/^- ``\([A-Za-z0-9_]*\)``: .*/\1/p' doc/known_issues.rst 2>/dev/null || true)

# A timeout counts as a failure here, with the exit code of the time limit.
names=()
while read -r name flist top seed args; do
  if [ -n "$filter" ]; then
    picked=0
    for glob in "${globs[@]}"; do
      [[ "$name" == $glob ]] && picked=1
    done
    [ $picked -eq 0 ] && continue
  fi
  names+=("$name")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one . "$build/$name.log" "$flist" "$top" "$seed" "$args" |
    sed 's/^timeout /fail /' >"$build/$name.result" &
done < <(list_rows)
wait

passed=0; failed=0; known_failed=0; fixed=()
for name in "${names[@]}"; do
  log="$build/$name.log"
  if [ -f "$build/$name.result" ]; then
    read -r result rc secs <"$build/$name.result"
  else
    result=fail; rc=none; secs=0
  fi
  if echo "$known" | grep -qx "$name"; then
    if [ "$result" = pass ]; then fixed+=("$name"); fi
    echo "known  $result $name (${secs}s) $log"
    known_failed=$((known_failed + 1))
    continue
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1)); echo "pass   $name (${secs}s)"
  else
    failed=$((failed + 1)); echo "FAIL   $name rc=$rc (${secs}s) $log"
    tail -n 20 "$log" | sed 's/^/    /'
  fi
done
for f in "${fixed[@]}"; do echo "note: $f is listed as failing but passed"; done
cpu=$(for name in "${names[@]}"; do tail -n 1 "$build/$name.time" 2>/dev/null; done |
  awk '{ total += $2 + $3 } END { printf "%.0f", total }')
echo "simulator CPU time of these tests: ${cpu}s"
echo "$known_failed known failing (listed in doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
