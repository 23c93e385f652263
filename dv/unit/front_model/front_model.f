-f rtl/cbd.f
dv/unit/front_model/tb_cbd_front_model.sv
