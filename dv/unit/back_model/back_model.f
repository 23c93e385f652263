-f rtl/cbd.f
dv/unit/back_model/tb_cbd_back_model.sv
