#!/bin/sh
# Job file of eqcheck for one unit: the reference against the routed netlist, guided by the
# synthesis stages. Arguments: the unit, its reference netlist, the wall budget in seconds, then
# the Liberty files.
unit=$1
reference=$2
budget=$3
shift 3
libraries=$(printf "'%s', " "$@")

# PORTS OF THE REFERENCE

inputs=$(awk -v unit="$unit" '
  $1 == "module" && index($2, unit "(") == 1 { inside = 1; found = 1 }
  inside && $1 == "input" { name = $NF; sub(/;$/, "", name); print name }
  inside && $1 == "endmodule" { exit }
  END { if (!found) exit 1 }
' "$reference") || {
  echo "eq_job.sh: no module $unit in $reference" >&2
  exit 1
}
if ! echo "$inputs" | grep -qx clk_i; then
  echo "eq_job.sh: $unit in $reference has no input clk_i" >&2
  exit 1
fi

# Units on a domain clock also take the free-running clock for their bank gates. Every gate counts
# as a clock of its own, so the rule on several clocks is off: the design has one clock, and the
# gates' glitch freedom rests on the latch of the gate cell, which the proof does not check.
clocks="'clk_i'"
if echo "$inputs" | grep -qx free_clk_i; then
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
budget_wall_s: $budget
report_json: eq/report.json
log_file: eq/eqcheck.log
JOB
