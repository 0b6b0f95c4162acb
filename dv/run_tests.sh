#!/usr/bin/env bash
# Runs the tests listed in dv/**/tests.list with the simulator command in SIM_CMD,
# up to TEST_JOBS at once.
# A line is: name file-list top seed [plusargs...] [randinit=MODULE]
# A test passes when the simulator exits 0 and its log ends with TEST PASSED.
# Tests listed in doc/known_issues.rst as "- ``name``: reason" are run and
# reported, but do not fail the run.
set -u
cd "$(dirname "$0")/.."
: "${SIM_CMD:?SIM_CMD is not set}"
filter="${1:-}"
build="${BUILD_DIR:-build}/tests"
jobs="${TEST_JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}"
mkdir -p "$build"
rm -f "$build"/*.result
known=$(sed -n 's/^- ``\([A-Za-z0-9_]*\)``: .*/\1/p' doc/known_issues.rst 2>/dev/null || true)

# one test: writes NAME.log and NAME.result (pass or fail, exit code, seconds)
run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 args=$5
  local log="$build/$name.log" opts=() arg expanded start rc result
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
  timeout "${TEST_TIMEOUT:-600}" $SIM_CMD -f "$flist" --top "$top" --seed "$seed" "${opts[@]}" \
    </dev/null >>"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && tail -n 5 "$log" | grep -q '^TEST PASSED'; then
    result=pass
  else
    result=fail
  fi
  echo "$result $rc $(( $(date +%s) - start ))" >"$build/$name.result"
}

names=()
while read -r name flist top seed args; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != $filter ]] && continue
  names+=("$name")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$name" "$flist" "$top" "$seed" "$args" &
done < <(cat $(find dv -name tests.list | sort))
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
echo "$known_failed known failing (listed in doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
