#!/bin/bash
# job file of the equivalence checker for one unit: module, input folder
# (relative to the job's folder, one level below it), Liberty files
set -euo pipefail
module=$1
inputs=$(basename "$2")
libraries=$3

list=""
for file in $libraries; do
  list="$list${list:+, }'$file'"
done

# an x or an undriven net of the RTL may take any value in the netlist
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$2/findings.txt"; then
  golden_x=dont_care
fi

cat <<JOB
input_paths:
  - ['$inputs/ref.v', '$inputs/ref.v.boxes']
  - ['$inputs/routed.v', '$inputs/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [$list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['$inputs/stages']
threads: ${EQ_THREADS:-4}
budget_wall_s: ${EQ_WALL_S:-3600}
report_json: 'report.json'
JOB
