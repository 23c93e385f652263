[tasks]
prove
cover

[options]
timeout 3600
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 60
cover: vcd_sim on

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL cbd_pkg.sv cbd_clock_gate.sv cbd_allocator.sv cbd_allocator_formal.sv --top cbd_allocator_formal
cover: read_slang -DFORMAL -DFORMAL_COVER cbd_pkg.sv cbd_clock_gate.sv cbd_allocator.sv cbd_allocator_formal.sv --top cbd_allocator_formal
prep -top cbd_allocator_formal

[files]
formal/cbd_formal_reset.svh
rtl/cbd_pkg.sv
formal/cbd_clock_gate.sv
rtl/cbd_allocator.sv
formal/allocator/cbd_allocator_formal.sv
