#!/usr/bin/env bash
# Builds every testbench of dv/**/tests.list with line and branch coverage, runs
# each test line once and merges the results into $COV_DIR.
set -u
cd "$(dirname "$0")/../.."
filter="${1:-}"
out="${COV_DIR:-build/coverage}"
jobs="${COV_JOBS:-4}"
run_jobs="${COV_RUN_JOBS:-${TEST_JOBS:-$(nproc)}}"
export VERILATOR="${COV_VERILATOR:-verilator}"
export VERILATOR_COVERAGE="${COV_MERGE:-verilator_coverage}"
export BUILD_JOBS="${COV_BUILD_JOBS:-2}"
export TEST_TIMEOUT="${COV_TIMEOUT:-1200}"
rm -rf "$out"
mkdir -p "$out/obj" "$out/run" "$out/dat"
export OUT="$(realpath "$out")"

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
[ -s "$out/tests.txt" ] || { echo "coverage: FAILED, no test matches '$filter'"; exit 1; }

# Every model builds from one copy of the sources, so that edits made to the
# tree during a long run never mix two versions of a file in the results
export SRC="$OUT/src"
mkdir -p "$SRC"
cp -r rtl dv include "$SRC/"

# The cluster builds take longest, so they start first
sort -u "$out/builds.txt" | awk '{print ($2 ~ /^dv\/top\//) ? 0 : 1, $0}' | sort -s -k1,1n |
  cut -d' ' -f2- >"$out/builds.sorted" && mv "$out/builds.sorted" "$out/builds.txt"

# One model per file list, top and parameter set. The compiler targets the
# generic x86-64, never the build host. Generated code is compiled without
# optimization because a testbench process becomes one function that takes
# the optimizer many minutes, and modules stay apart because the flattened
# cluster is half as large again.
convert_one() {
  local key=$1 flist=$2 top=$3; shift 3
  (cd "$SRC" && "$VERILATOR" --cc --exe --main --timing --coverage-line --coverage-user --assert \
    -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE --x-assign unique --x-initial unique \
    -fno-inline -f "$flist" --top-module "$top" "$@" -Mdir "$OUT/obj/$key" -o sim \
    -CFLAGS "-march=x86-64 -mtune=generic") >"$OUT/obj/$key.log" 2>&1
}

compile_one() {
  local key=$1 top=$2 build_jobs=$3
  cp "$OUT"/obj/runtime/*.o "$OUT/obj/$key/" 2>/dev/null
  make -C "$OUT/obj/$key" -f "V$top.mk" -j "$build_jobs" OPT_FAST=-O0 OPT_SLOW=-O0 \
    >>"$OUT/obj/$key.log" 2>&1
}

# A model is converted and compiled, then its test lines go to the runner at
# once, so the unit tests run while the cluster models are still compiling.
# The status goes to build.log and the test lines to standard output.
model_one() {
  local key=$1 flist=$2 top=$3; shift 3
  local start=$SECONDS
  local build_jobs=$BUILD_JOBS
  # The cluster models are the long pole, so they get twice the jobs
  [[ "$flist" == dv/top/* ]] && build_jobs=$((BUILD_JOBS * 2))
  if convert_one "$key" "$flist" "$top" "$@" && compile_one "$key" "$top" "$build_jobs"; then
    echo "built  $key ($((SECONDS - start))s)" >>"$OUT/build.log"
  else
    { echo "BUILD FAILED $key ($OUT/obj/$key.log)"
      grep -m 5 '%Error' "$OUT/obj/$key.log"; } >>"$OUT/build.log"
  fi
  awk -v key="$key" '$2 == key' "$OUT/tests.txt"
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
  (cd "$SRC" && timeout "$TEST_TIMEOUT" "$OUT/obj/$key/sim" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$OUT/dat/$name.dat" "$@") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -v '^- ' "$log" | tail -n 5 | grep -q '^TEST PASSED'; then
    echo "pass   $name ($((SECONDS - start))s)"
  else
    echo "FAIL   $name rc=$rc ($((SECONDS - start))s) $log"
    rm -f "$OUT/dat/$name.dat"
  fi
}
export -f convert_one compile_one model_one run_one

# Simulator runtime, compiled once from a unit model and shared
: >"$out/build.log"
first=$(awk '$2 !~ /^dv\/top\// { print; exit }' "$out/builds.txt")
[ -n "$first" ] || first=$(head -n 1 "$out/builds.txt")
read -r key flist top params <<<"$first"
mkdir -p "$out/obj/runtime"
if convert_one "$key" "$flist" "$top" $params; then
  mk="$out/obj/$key/V$top.mk"
  runtime=$(make -s --no-print-directory -C "$(dirname "$mk")" -f "$(basename "$mk")" \
    --eval 'print-runtime: ; @echo $(VK_GLOBAL_OBJS)' print-runtime)
  if make -C "$(dirname "$mk")" -f "$(basename "$mk")" -j "$jobs" $runtime \
      >"$out/obj/runtime.log" 2>&1; then
    for object in $runtime; do cp "$(dirname "$mk")/$object" "$out/obj/runtime/"; done
  else
    echo "BUILD FAILED runtime ($out/obj/runtime.log)" | tee -a "$out/build.log"
  fi
fi

# Builds feed the runner through a pipe
mkfifo "$out/ready"
xargs -P "$run_jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/ready" | tee "$out/run.log" &
runner=$!
xargs -P "$jobs" -L 1 bash -c 'model_one "$@"' _ <"$out/builds.txt" >"$out/ready"
wait "$runner"
rm -f "$out/ready"
grep -v '^built' "$out/build.log"
echo "coverage: $(grep -c '^built' "$out/build.log") of $(wc -l <"$out/builds.txt") models built"

# Merge and annotate
dats=$(ls "$out"/dat/*.dat 2>/dev/null)
[ -n "$dats" ] || { echo "coverage: FAILED, no test produced coverage"; exit 1; }
{ "$VERILATOR_COVERAGE" --write "$OUT/merged.dat" $dats &&
  (cd "$SRC" && "$VERILATOR_COVERAGE" --annotate "$OUT/annotated" --annotate-min 1 \
    "$OUT/merged.dat" >/dev/null); } ||
  { echo "coverage: FAILED, the results could not be merged"; exit 1; }
(cd "$SRC" && python3 dv/coverage/summary.py "$OUT/merged.dat" dv/coverage/README.rst) \
  >"$out/summary.txt"
rc=$?
awk '/^excluded:$/ { skip = 1 } !skip || /^coverage:/' "$out/summary.txt"

# Verdict
# A test whose model did not build fails like any other, so a known issue
# can name it.
known=$(sed -n 's/^- ``\([A-Za-z0-9_]*\)``: .*/\1/p' doc/known_issues.rst 2>/dev/null || true)
bad=0
while read -r _ name _; do
  if echo "$known" | grep -qx "$name"; then
    echo "coverage: $name fails, listed as a known issue"
  else
    echo "coverage: FAILED, $name did not pass"
    bad=1
  fi
done < <(grep '^FAIL' "$out/run.log")
if [ "$(grep -c . "$out/run.log")" -ne "$(grep -c . "$out/tests.txt")" ]; then
  echo "coverage: FAILED, some tests never ran"
  bad=1
fi
[ $rc -eq 0 ] || bad=1
[ $bad -eq 0 ] && echo "coverage: passed"
exit $bad
