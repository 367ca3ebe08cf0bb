--top-module tb_dec
rtl/nb_pkg.sv
rtl/nb_dec_delay.sv
rtl/nb_dec.sv
dv/model/nb_model_pkg.sv
dv/model/nb_model.c
dv/unit/dec/tb_dec.sv
