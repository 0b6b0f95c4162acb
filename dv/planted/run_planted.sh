#!/usr/bin/env bash
# Applies each deliberate bug of dv/planted/bugs.csv to a copy of rtl/ and dv/
# outside the repository, runs the test named for it there and reports whether
# the test caught the bug. Usage: run_planted.sh [bug-number]
set -u
cd "$(dirname "$0")/../.."
: "${SIM_CMD:?SIM_CMD is not set}"
root=$(pwd)
work=$(realpath -m "${BUILD_DIR:-build}")/planted
only="${1:-}"
mkdir -p "$work"

rows=$(python3 -c '
import csv
rows = list(csv.reader(open("dv/planted/bugs.csv")))[1:]
for i, r in enumerate(rows, 1):
    print("\t".join([str(i)] + r[:4]))
')

# run one listed test in a tree, pass or fail
run_test() {
  "$root/dv/run_tests.sh" --one "$2" --tree "$1" --log "$3" >/dev/null
}

# every test must pass on the unchanged RTL first
clean="$work/clean"
rm -rf "$clean"; mkdir -p "$clean"
cp -r "$root/rtl" "$root/dv" "$clean/"
declare -A baseline
caught=0; missed=0; broken=0
while IFS=$'\t' read -r num file old new test; do
  [ -n "$only" ] && [ "$num" != "$only" ] && continue
  if [ -z "${baseline[$test]:-}" ]; then
    if run_test "$clean" "$test" "$work/clean_$test.log"; then baseline[$test]=pass; else baseline[$test]=fail; fi
  fi
  if [ "${baseline[$test]}" != pass ]; then
    echo "bug $num: not run, $test fails without the bug"; broken=$((broken + 1)); continue
  fi
  tree="$work/bug$num"
  rm -rf "$tree"; mkdir -p "$tree"
  cp -r "$root/rtl" "$root/dv" "$tree/"
  if ! python3 - "$tree/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: old text found {text.count(old)} times")
open(path, "w").write(text.replace(old, new))
PY
  then
    echo "bug $num: not applied"; broken=$((broken + 1)); continue
  fi
  if run_test "$tree" "$test" "$work/bug$num.log"; then
    echo "bug $num: MISSED by $test ($file)"; missed=$((missed + 1))
  else
    echo "bug $num: caught by $test ($file)"; caught=$((caught + 1))
  fi
done <<< "$rows"
echo "$caught caught, $missed missed, $broken not run"
[ $missed -eq 0 ] && [ $broken -eq 0 ]
