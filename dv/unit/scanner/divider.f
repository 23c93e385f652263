rtl/cbd_divider.sv
dv/unit/scanner/tb_cbd_divider.sv
