--top-module tb_spy
rtl/nb_pkg.sv
rtl/nb_ram_sp.sv
rtl/nb_spy_regs.sv
rtl/nb_spy_capture.sv
rtl/nb_spy_range.sv
rtl/nb_spy_readout.sv
rtl/nb_spy_playback.sv
rtl/nb_spy.sv
dv/unit/spy/tb_spy_pkg.sv
dv/unit/spy/tb_spy.sv
