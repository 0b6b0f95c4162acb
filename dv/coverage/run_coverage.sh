#!/usr/bin/env bash
# Builds every testbench of dv/**/tests.list with line and branch coverage, runs
# each test line once and merges the results into $COV_DIR.
set -u
cd "$(dirname "$0")/../.."
filter="${1:-}"
out="${COV_DIR:-build/coverage}"
jobs="${COV_JOBS:-4}"
run_jobs="${COV_RUN_JOBS:-$(nproc)}"
export VERILATOR="${COV_VERILATOR:-verilator}"
export VERILATOR_COVERAGE="${COV_MERGE:-verilator_coverage}"
export BUILD_JOBS="${COV_BUILD_JOBS:-2}"
export TEST_TIMEOUT="${COV_TIMEOUT:-300}"
export OUT="$out"
rm -rf "$out"
mkdir -p "$out/obj" "$out/run" "$out/dat"

# Test lines to build and run
# Parameter overrides select a build, everything else is given at run time.
# A random initial state becomes random initial values in every module.
: >"$out/tests.txt"
: >"$out/builds.txt"
while read -r name flist top seed args; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != $filter ]] && continue
  params=""; plus=""
  set -- $args
  while [ $# -gt 0 ]; do
    case "$1" in
      -G) params="$params -G$2"; shift ;;
      -G*) params="$params $1" ;;
      randinit=*) plus="$plus +verilator+rand+reset+2" ;;
      +*) plus="$plus $1" ;;
      *) echo "coverage: FAILED, $name has an option the coverage run cannot map: $1"; exit 1 ;;
    esac
    shift
  done
  key="$top.$(basename "$flist" .f)$(echo "$params" | tr -c 'A-Za-z0-9\n' '_')"
  echo "$key $flist $top$params" >>"$out/builds.txt"
  echo "$name $key $seed$plus" >>"$out/tests.txt"
done < <(cat $(find dv -name tests.list | sort))
# The cluster builds take longest, so they start first
sort -u "$out/builds.txt" | awk '{print ($2 ~ /^dv\/top\//) ? 0 : 1, $0}' | sort -s -k1,1n |
  cut -d' ' -f2- >"$out/builds.sorted" && mv "$out/builds.sorted" "$out/builds.txt"
[ -s "$out/tests.txt" ] || { echo "coverage: FAILED, no test matches '$filter'"; exit 1; }

# One model per file list, top and parameter set. The compiler targets the
# generic x86-64, never the build host. Generated code is compiled without
# optimization because a testbench process becomes one function that takes
# the optimizer many minutes, and modules stay apart because the flattened
# cluster is half as large again.
convert_one() {
  local key=$1 flist=$2 top=$3; shift 3
  "$VERILATOR" --cc --exe --main --timing --coverage-line --coverage-user --assert \
    -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE --x-assign unique --x-initial unique \
    -fno-inline -f "$flist" --top-module "$top" "$@" -Mdir "$OUT/obj/$key" -o sim \
    -CFLAGS "-march=x86-64 -mtune=generic" >"$OUT/obj/$key.log" 2>&1 ||
    { echo "BUILD FAILED $key ($OUT/obj/$key.log)"; grep -m 5 '%Error' "$OUT/obj/$key.log"; }
}

# The two cluster models are the long pole, so they get twice the jobs
build_one() {
  local key=$1 flist=$2 top=$3
  local start=$SECONDS
  local build_jobs=$BUILD_JOBS
  [[ "$flist" == dv/top/* ]] && build_jobs=$((BUILD_JOBS * 2))
  [ -f "$OUT/obj/$key/V$top.mk" ] || return
  cp "$OUT"/obj/runtime/*.o "$OUT/obj/$key/" 2>/dev/null
  if make -C "$OUT/obj/$key" -f "V$top.mk" -j "$build_jobs" OPT_FAST=-O0 OPT_SLOW=-O0 \
      >>"$OUT/obj/$key.log" 2>&1; then
    echo "built  $key ($((SECONDS - start))s)"
  else
    echo "BUILD FAILED $key ($OUT/obj/$key.log)"
  fi
}

# One test line, pass as in dv/run_tests.sh
run_one() {
  local name=$1 key=$2 seed=$3; shift 3
  local log="$OUT/run/$name.log"
  local start=$SECONDS
  if [ ! -x "$OUT/obj/$key/sim" ]; then
    echo "FAIL   $name (not built)"
    return
  fi
  timeout "$TEST_TIMEOUT" "$OUT/obj/$key/sim" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$OUT/dat/$name.dat" "$@" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -v '^- ' "$log" | tail -n 5 | grep -q '^TEST PASSED'; then
    echo "pass   $name ($((SECONDS - start))s)"
  else
    echo "FAIL   $name rc=$rc ($((SECONDS - start))s) $log"
    rm -f "$OUT/dat/$name.dat"
  fi
}
export -f convert_one build_one run_one

# Every model shares one build of the simulator runtime
xargs -P "$jobs" -L 1 bash -c 'convert_one "$@"' _ <"$out/builds.txt" | tee "$out/build.log"
first=$(while read -r key _ top _; do
  [ -f "$out/obj/$key/V$top.mk" ] && echo "$out/obj/$key/V$top.mk" && break
done <"$out/builds.txt")
if [ -n "$first" ]; then
  mkdir -p "$out/obj/runtime"
  runtime=$(make -s --no-print-directory -C "$(dirname "$first")" -f "$(basename "$first")" \
    --eval 'print-runtime: ; @echo $(VK_GLOBAL_OBJS)' print-runtime)
  make -C "$(dirname "$first")" -f "$(basename "$first")" -j "$jobs" $runtime \
    >"$out/obj/runtime.log" 2>&1 || echo "BUILD FAILED runtime ($out/obj/runtime.log)"
  for object in $runtime; do cp "$(dirname "$first")/$object" "$out/obj/runtime/"; done
fi
xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ <"$out/builds.txt" | tee -a "$out/build.log"
xargs -P "$run_jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/tests.txt" | tee "$out/run.log"

# Merge and annotate
dats=$(ls "$out"/dat/*.dat 2>/dev/null)
[ -n "$dats" ] || { echo "coverage: FAILED, no test produced coverage"; exit 1; }
{ "$VERILATOR_COVERAGE" --write "$out/merged.dat" $dats &&
  "$VERILATOR_COVERAGE" --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null; } ||
  { echo "coverage: FAILED, the results could not be merged"; exit 1; }
python3 dv/coverage/summary.py "$out/merged.dat" dv/coverage/README.rst \
  >"$out/summary.txt"
rc=$?
awk '/^excluded:$/ { skip = 1 } !skip || /^coverage:/' "$out/summary.txt"

# Verdict
known=$(sed -n 's/^- ``\([A-Za-z0-9_]*\)``: .*/\1/p' doc/known_issues.rst 2>/dev/null || true)
bad=0
if grep -q '^BUILD FAILED' "$out/build.log"; then
  echo "coverage: FAILED, $(grep -c '^BUILD FAILED' "$out/build.log") testbench builds failed"
  bad=1
fi
while read -r _ name _; do
  if echo "$known" | grep -qx "$name"; then
    echo "coverage: $name fails, listed as a known issue"
  else
    echo "coverage: FAILED, $name did not pass"
    bad=1
  fi
done < <(grep '^FAIL' "$out/run.log")
[ $rc -eq 0 ] || bad=1
[ $bad -eq 0 ] && echo "coverage: passed"
exit $bad
