--top-module tb_feat
--x-initial unique
--x-assign unique
rtl/nb_pkg.sv
rtl/nb_sort.sv
rtl/nb_feat_sine.sv
rtl/nb_feat_pair.sv
rtl/nb_feat_mht.sv
rtl/nb_feat.sv
dv/model/nb_model_pkg.sv
dv/model/nb_model.c
dv/unit/feat/tb_feat.sv
