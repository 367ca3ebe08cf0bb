--top-module tb_acc
-GBuildSel=1
-GNumTrees=128
rtl/nb_pkg.sv
rtl/nb_acc_csa.sv
rtl/nb_acc.sv
dv/model/nb_model_pkg.sv
dv/model/nb_model.c
dv/unit/acc/tb_acc.sv
