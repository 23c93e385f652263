#!/bin/sh
# Job file of eqcheck for one unit: the reference against the routed netlist, guided by the
# synthesis stages. Arguments: the unit, then the Liberty files.
unit=$1
shift
libraries=$(printf "'%s', " "$@")

cat <<JOB
input_paths:
  - ['eq/ref.v', 'eq/ref.v.boxes']
  - ['flow/routed.v', 'eq/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${libraries%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['synth/stages']
threads: 3
budget_wall_s: 3600
report_json: eq/report.json
log_file: eq/eqcheck.log
JOB
