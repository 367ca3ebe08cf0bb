--top-module tb_resync
rtl/nb_pkg.sv
rtl/nb_csr_model.sv
rtl/nb_csr.sv
rtl/nb_ttc.sv
dv/model/nb_model.c
dv/model/nb_align.c
dv/model/nb_model_pkg.sv
dv/unit/resync/tb_resync.sv
