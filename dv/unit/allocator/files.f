rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_allocator.sv
dv/unit/allocator/tb_cbd_allocator.sv
