[tasks]
slots

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl --top nb_ttc_fv rtl/nb_pkg.sv rtl/nb_ttc.sv nb_ttc_fv.sv
prep -top nb_ttc_fv

[files]
rtl ../rtl
nb_ttc_fv.sv
