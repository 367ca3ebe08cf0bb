[tasks]
delay

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl --top nb_dec_delay_fv rtl/nb_pkg.sv rtl/nb_ram_2p.sv rtl/nb_dec_delay.sv nb_regfile_fv.sv nb_dec_delay_fv.sv
prep -top nb_dec_delay_fv

[files]
rtl ../rtl
nb_regfile_fv.sv
nb_dec_delay_fv.sv
