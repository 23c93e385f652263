-f rtl/cbd.f
dv/unit/scanner_model/tb_cbd_scanner_model.sv
