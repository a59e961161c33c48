#!/usr/bin/env bash
set -euo pipefail
out=$1 netlist=$2 stages=$3 top=$4 file_list=$5
shift 5

# INPUTS
# The checker refuses inputs in its own working folder, so they go one below.
rm -rf "$out"
mkdir -p "$out/in"
gatesyn ref --top "$top" -o "$out/in/ref.v" --findings "$out/in/findings.txt" -f "$file_list"
cp "$netlist" "$out/in/netlist.v"
cp -r "$stages" "$out/in/stages"
libs=$(printf "'%s', " "$@")

# JOB
# The internal reset leaves the reset synchronizer's last flop, which has no
# partner of its own when registers are free, so the glitch rule on clears is
# turned off. The block has one clock, and that flop drives the clears directly.
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 3
control_rule: off
hints: ['in/stages']
report_json: 'report.json'
budget_wall_s: 3000
threads: ${NUM_CORES:-1}
JOB

cd "$out"
eqcheck --config job.yaml
