[tasks]
delay
delay_macro

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
# the wrapper's simulation model gives x for an undefined read, made free here
delay: read_slang --single-unit -U SYNTHESIS -I rtl --top nb_dec_delay_fv nb_formal_macros.svh rtl/nb_pkg.sv rtl/nb_ram_2p.sv rtl/nb_dec_delay.sv nb_dec_delay_fv.sv
delay_macro: read_slang -D SYNTHESIS -D FV_RAM_MACRO -I rtl --top nb_dec_delay_fv rtl/nb_pkg.sv rtl/nb_ram_2p.sv rtl/nb_dec_delay.sv nb_regfile_fv.sv nb_dec_delay_fv.sv
hierarchy -top nb_dec_delay_fv
proc
setundef -anyseq
prep -top nb_dec_delay_fv

[files]
rtl ../rtl
nb_formal_macros.svh
nb_regfile_fv.sv
nb_dec_delay_fv.sv
