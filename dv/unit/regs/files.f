rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_regs.sv
dv/unit/regs/tb_cbd_regs.sv
dv/unit/regs/cbd_regs_header.c
