[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL cbd_pkg.sv cbd_clock_gate.sv cbd_allocator.sv cbd_allocator_formal.sv --top cbd_allocator_formal
prep -top cbd_allocator_formal

[files]
rtl/cbd_pkg.sv
formal/cbd_clock_gate.sv
rtl/cbd_allocator.sv
formal/allocator/cbd_allocator_formal.sv
