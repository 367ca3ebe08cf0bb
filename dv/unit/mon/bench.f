--top-module tb_mon
-GDecisionDelay=20
rtl/nb_pkg.sv
rtl/nb_mon.sv
dv/unit/mon/tb_mon.sv
