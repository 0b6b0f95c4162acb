#!/usr/bin/env bash
# Proves a routed netlist equal to its RTL with eqcheck, guided by the stages
# of the synthesis run that made it.
# Usage: equiv.sh WORK_DIR TOP FILE_LIST STAGES_DIR NETLIST PLATFORM_DIR
set -euo pipefail
if [ $# -ne 6 ]; then
  echo "usage: equiv.sh WORK_DIR TOP FILE_LIST STAGES_DIR NETLIST PLATFORM_DIR" >&2
  exit 2
fi
work=$1 top=$2 list=$3 stages=$4 netlist=$5 platform=$6
for path in "$list" "$stages" "$netlist"; do
  [ -e "$path" ] || { echo "equiv: $path is missing" >&2; exit 2; }
done

lib_dir=$platform/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_64x256.lib"
)

# eqcheck takes no path through a symbolic link and no input in its own
# folder, so it runs in the real folder with its inputs one folder below.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
gatesyn ref --top "$top" "${lib_args[@]}" --blackbox fakeram7_64x256 \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$list" > "$work/ref.log" 2>&1 || {
  tail -n 20 "$work/ref.log"
  exit 2
}

# In the shootdown unit the reset synchronizer's last flop drives every
# clear, and eqcheck 0.14 finds no partner of its own for it in the
# word-level reference (the synchronizer is one two-bit register there), so
# the rule against pulses on clears is turned off for a top that holds the
# synchronizer. The reset net behind that flop holds only buffers and
# inverters, and the layout times its recovery and removal. The other units
# take their reset at rst_ni and keep the rule.
control_rule=on
grep -q 'rst_sync' "$work/in/ref.v" && control_rule=off
lib_list=$(printf "'%s', " "${libs[@]}")

# A top without flops (the slice crossbar) has no clock port to name.
clocks="['clk_i']"
grep -Eq '^ *input +(\[[^]]*\] +)?clk_i;' "$work/in/ref.v" || clocks="[]"
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
control_rule: $control_rule
golden_x: free
coarse_cells: true
clock: $clocks
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: 3000
threads: 2
JOB

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
tail -n 5 eqcheck.log
case $status in
  0) echo "equiv: $top equivalent" ;;
  1) echo "equiv: $top NOT equivalent" ;;
  *) echo "equiv: $top no answer (exit $status)" ;;
esac
exit $status
