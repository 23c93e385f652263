#!/bin/sh
# Job file of eqcheck for one unit: the reference against the routed netlist, guided by the
# synthesis stages. Arguments: the unit, then the Liberty files.
unit=$1
shift
libraries=$(printf "'%s', " "$@")

# Units on a domain clock also take the free-running clock for their bank gates. Every gate counts
# as a clock of its own, so the rule on several clocks is off: the design has one clock, and the
# gates' glitch freedom rests on the latch of the gate cell, which the proof does not check.
clocks="'clk_i'"
if grep -Eq "input +logic +free_clk_i" "$(dirname "$0")/../rtl/$unit.sv"; then
  clocks="'clk_i', 'free_clk_i'"
fi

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
clock: [$clocks]
control_rule: off
hints: ['synth/stages']
threads: 3
budget_wall_s: 3600
report_json: eq/report.json
log_file: eq/eqcheck.log
JOB
