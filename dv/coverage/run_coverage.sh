#!/usr/bin/env bash
# Builds every testbench of dv/**/tests.list with line and branch coverage, runs
# each test line once and merges the results into $COV_DIR.
set -u
# The whole script is one block, so bash has read all of it before the
# long run starts, and an edit of this file during the run does no harm.
{
cd "$(dirname "$0")/../.."
filter="$*"
read -ra globs <<<"$filter"
out="${COV_DIR:-build/coverage}"
jobs="${COV_JOBS:-$(nproc)}"
export VERILATOR="${COV_VERILATOR:-verilator}"
export VERILATOR_COVERAGE="${COV_MERGE:-verilator_coverage}"
export TEST_TIMEOUT="${COV_TIMEOUT:-1200}"
export RTL_OPT="${COV_RTL_OPT:--O1}"
export BUILD_TIMEOUT="${COV_BUILD_TIMEOUT:-5400}"
lists="${COV_LISTS:-dv}"
rm -rf "$out"
mkdir -p "$out/obj" "$out/run" "$out/dat" "$out/time"
export OUT="$(realpath "$out")"

# Test lines to build and run
# Parameter overrides select a build, everything else is given at run time.
# A random initial state becomes random initial values in every module.
: >"$out/tests.txt"
: >"$out/builds.txt"
while read -r name flist top seed args; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ -n "$filter" ]; then
    picked=0
    for glob in "${globs[@]}"; do
      [[ "$name" == $glob ]] && picked=1
    done
    [ $picked -eq 0 ] && continue
  fi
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
done < <(cat $(find $lists -name tests.list | sort))
[ -s "$out/tests.txt" ] || { echo "coverage: FAILED, no test matches '$filter'"; exit 1; }

# Every model builds from one copy of the sources, so that edits made to the
# tree during a long run never mix two versions of a file in the results
export SRC="$OUT/src"
mkdir -p "$SRC"
cp -r rtl dv include "$SRC/"

# The cluster models take longest, so they come first
sort -u "$out/builds.txt" | awk '{print ($2 ~ /^dv\/top\//) ? 0 : 1, $0}' | sort -s -k1,1n |
  cut -d' ' -f2- >"$out/builds.sorted" && mv "$out/builds.sorted" "$out/builds.txt"

# One model per file list, top and parameter set. The compiler targets the
# generic x86-64, never the build host. The testbench module is compiled
# without optimization because each of its processes becomes one function
# that takes the optimizer many minutes. The RTL is optimized (RTL_OPT),
# which pays for itself over the rows of every model, the cluster models
# included. Modules stay apart because the flattened cluster is half as
# large again. Each step leaves its wall and CPU seconds in time/.
timed() {
  local label=$1; shift
  local TIMEFORMAT='%R %U %S'
  { time "$@" 2>&3; } 3>&2 2>"$OUT/time/$label"
}

# The duplicate-logic search of the gate optimizer stalls on the state
# snapshot model (still running after seven CPU minutes, where the whole gate
# stage takes 2 seconds without it), so that model converts with -fno-dedup.
# Verilator warns that turning off the whole gate optimizer instead may
# upset the evaluation order.
# A conversion that outlasts BUILD_TIMEOUT fails.
verilate() {
  local dir=$1 flist=$2 top=$3; shift 3
  local extra=()
  case "$flist" in dv/top/tb_state.f) extra=(-fno-dedup) ;; esac
  (cd "$SRC" && timeout "$BUILD_TIMEOUT" "$VERILATOR" --cc --exe --main --timing --coverage-line \
    --coverage-user --assert -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE --x-assign unique \
    --x-initial unique -fno-inline "${extra[@]}" dv/coverage/coverage.vlt -f "$flist" \
    --top-module "$top" "$@" -Mdir "$dir" -o sim -CFLAGS "-march=x86-64 -mtune=generic")
}

convert_one() {
  local key=$1; shift
  timed "convert.$key" verilate "$OUT/obj/$key" "$@" >"$OUT/obj/$key.log" 2>&1
}

# The compiler jobs come from the job slots of the make that runs the flow.
# The precompiled header only serves files built at its own level, so the
# testbench files include the plain header when the levels differ.
compile_one() {
  local key=$1 top=$2 opt=$3 bench="V${2}_${2}%.o"
  local split=()
  if [ "$opt" != -O0 ]; then
    split=(--eval "$bench: override OPT_FAST = -O0" --eval "$bench: override OPT_SLOW = -O0"
      --eval "$bench: override VK_PCH_I_FAST = -include V${top}__pch.h"
      --eval "$bench: override VK_PCH_I_SLOW = -include V${top}__pch.h")
  fi
  cp "$OUT"/obj/runtime/*.o "$OUT/obj/$key/" 2>/dev/null
  timed "compile.$key" make -C "$OUT/obj/$key" -f "V$top.mk" OPT_FAST="$opt" OPT_SLOW="$opt" \
    "${split[@]}" >>"$OUT/obj/$key.log" 2>&1
}

# A model whose conversion or compilation fails leaves no sim, and its tests
# fail
build_one() {
  local key=$1 top=$2 opt=$3
  if [ "$(cat "$OUT/obj/$key.converted")" = 0 ] && compile_one "$key" "$top" "$opt"; then
    echo "built  $key" >"$OUT/obj/$key.status"
  else
    rm -f "$OUT/obj/$key/sim"
    { echo "BUILD FAILED $key ($OUT/obj/$key.log)"
      grep -m 5 '%Error' "$OUT/obj/$key.log"; } >"$OUT/obj/$key.status"
  fi
}

# Simulator runtime, compiled once and shared. It comes from a conversion of
# its own, so that it need not wait for a model in the queue.
runtime_one() {
  local flist=$1 top=$2; shift 2
  local dir="$OUT/obj/runtime" objects
  mkdir -p "$dir"
  if verilate "$dir/model" "$flist" "$top" "$@" >"$OUT/obj/runtime.log" 2>&1; then
    objects=$(make -s --no-print-directory -C "$dir/model" -f "V$top.mk" \
      --eval 'print-runtime: ; @echo $(VK_GLOBAL_OBJS)' print-runtime 2>/dev/null)
  fi
  if [ -n "${objects:-}" ] && timed runtime make -C "$dir/model" -f "V$top.mk" $objects \
      >>"$OUT/obj/runtime.log" 2>&1; then
    for object in $objects; do cp "$dir/model/$object" "$dir/"; done
  else
    echo "BUILD FAILED runtime ($OUT/obj/runtime.log)" >"$OUT/obj/runtime.status"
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
  (cd "$SRC" && timed "run.$name" timeout "$TEST_TIMEOUT" "$OUT/obj/$key/sim" \
    +verilator+seed+"$seed" +verilator+coverage+file+"$OUT/dat/$name.dat" "$@") >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -v '^- ' "$log" | tail -n 5 | grep -q '^TEST PASSED'; then
    echo "pass   $name ($((SECONDS - start))s)"
  else
    echo "FAIL   $name rc=$rc ($((SECONDS - start))s) $log"
    rm -f "$OUT/dat/$name.dat"
  fi
}
export -f timed verilate convert_one compile_one build_one runtime_one run_one

# The flow is a makefile, so that one set of job slots serves the conversions,
# the compiler jobs of every model and the tests. A model's tests start as
# soon as it is built, so the unit tests run while the cluster models compile.
first=$(awk '$2 !~ /^dv\/top\// { print; exit }' "$out/builds.txt")
[ -n "$first" ] || first=$(head -n 1 "$out/builds.txt")
read -r _ first_flist first_top first_params <<<"$first"
# The runtime goes first, then the tests of the cluster models in the order
# of the models, so their builds take the first job slots
goals=$(awk 'NR == FNR { order[$1] = NR; next } { print order[$2], $1 }' \
  "$out/builds.txt" "$out/tests.txt" | sort -s -n -k1,1 | awk '{ printf " run/%s.result", $2 }')
{
  echo "SHELL := /bin/bash"
  echo "all: obj/runtime.done$goals"
  echo "obj/runtime.done:"
  echo "	+@runtime_one $first_flist $first_top $first_params; touch \$@"
  while read -r key flist top params; do
    echo "obj/$key.converted:"
    echo "	@convert_one $key $flist $top $params; echo \$\$? >\$@"
    echo "obj/$key.done: obj/$key.converted obj/runtime.done"
    echo "	+@build_one $key $top $RTL_OPT; touch \$@"
  done <"$out/builds.txt"
  while read -r name key seed plus; do
    echo "run/$name.result: obj/$key.done"
    echo "	@run_one $name $key $seed $plus >\$@"
  done <"$out/tests.txt"
} >"$out/flow.mk"

start=$SECONDS
(unset MAKEFLAGS MFLAGS MAKELEVEL; make -C "$OUT" -f flow.mk -k -j "$jobs" all) >"$out/make.log" 2>&1
echo "coverage: flow took $((SECONDS - start))s on $jobs job slots"

# Build and test status
cat "$out"/obj/*.status 2>/dev/null >"$out/build.log"
cat "$out"/obj/runtime.status 2>/dev/null | tee -a "$out/build.log"
: >"$out/run.log"
while read -r name _; do
  if [ -s "$out/run/$name.result" ]; then
    cat "$out/run/$name.result"
  else
    echo "FAIL   $name (never ran)"
  fi
done <"$out/tests.txt" >"$out/run.log"
cat "$out/run.log"
grep -v '^built' "$out/build.log"
echo "coverage: $(grep -c '^built' "$out/build.log") of $(wc -l <"$out/builds.txt") models built"

# Wall and CPU seconds of every step
for file in "$out"/time/*; do
  [ -f "$file" ] || continue
  label=${file##*/}
  tail -n 1 "$file" | awk -v kind="${label%%.*}" -v what="${label#*.}" \
    '{ printf "%-8s %-48s %8.1f %8.1f\n", kind, what, $1, $2 + $3 }'
done >"$out/times.txt"

# Merge and annotate
dats=$(ls "$out"/dat/*.dat 2>/dev/null)
[ -n "$dats" ] || { echo "coverage: FAILED, no test produced coverage"; exit 1; }
{ "$VERILATOR_COVERAGE" --write "$OUT/merged.dat" $dats &&
  (cd "$SRC" && "$VERILATOR_COVERAGE" --annotate "$OUT/annotated" --annotate-min 1 \
    "$OUT/merged.dat" >/dev/null); } ||
  { echo "coverage: FAILED, the results could not be merged"; exit 1; }
# Every point of a cover-point file (dv/**/*_cover.sv, *_cover.svh) that a
# model read must be in the results, so a point cannot drop out unseen
covers=$(cat "$out"/obj/*/V*__ver.d 2>/dev/null | tr ' ' '\n' |
  grep -E '^dv/.*_cover\.svh?$' | sort -u)
(cd "$SRC" && python3 dv/coverage/summary.py "$OUT/merged.dat" dv/coverage/README.rst $covers) \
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
[ $rc -eq 0 ] || bad=1
[ $bad -eq 0 ] && echo "coverage: passed"
exit $bad
}
