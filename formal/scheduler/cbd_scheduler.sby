# Scheduler with a 256-sample ring.
# tokens: one token per context and the grant bound on four contexts, k-induction at depth 4.
# pointers: abort point and job start samples on two contexts, k-induction at depth 2.
# bmc: every property on two contexts, bounded to 8 cycles.
# bmc_tokens: tokens and grant bound on four contexts, bounded to 24 cycles.
# cover: reachability, depth 24.
[tasks]
tokens
pointers
bmc
bmc_tokens
cover

[options]
timeout 3600
tokens: mode prove
tokens: depth 4
pointers: mode prove
pointers: depth 2
bmc: mode bmc
bmc: depth 8
bmc_tokens: mode bmc
bmc_tokens: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
tokens: read_slang -DSYNTHESIS -DFORMAL_INDUCTION cbd_pkg.sv cbd_clock_gate.sv cbd_scheduler.sv cbd_scheduler_formal.sv --top cbd_scheduler_formal
pointers: read_slang -DSYNTHESIS -DFORMAL_INDUCTION -DCHECK_POINTERS -DFORMAL_TWO_CONTEXTS cbd_pkg.sv cbd_clock_gate.sv cbd_scheduler.sv cbd_scheduler_formal.sv --top cbd_scheduler_formal
bmc: read_slang -DSYNTHESIS -DCHECK_POINTERS -DFORMAL_TWO_CONTEXTS cbd_pkg.sv cbd_clock_gate.sv cbd_scheduler.sv cbd_scheduler_formal.sv --top cbd_scheduler_formal
bmc_tokens: read_slang -DSYNTHESIS cbd_pkg.sv cbd_clock_gate.sv cbd_scheduler.sv cbd_scheduler_formal.sv --top cbd_scheduler_formal
cover: read_slang -DSYNTHESIS cbd_pkg.sv cbd_clock_gate.sv cbd_scheduler.sv cbd_scheduler_formal.sv --top cbd_scheduler_formal
prep -top cbd_scheduler_formal

[files]
formal/cbd_formal_reset.svh
rtl/cbd_pkg.sv
formal/cbd_clock_gate.sv
rtl/cbd_scheduler.sv
formal/scheduler/cbd_scheduler_formal.sv
