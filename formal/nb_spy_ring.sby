[tasks]
readout readout_side
playback playback_side
readout_obj readout_side
playback_obj playback_side

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
readout: read_slang -D SYNTHESIS -I rtl -G Playback=0 --top nb_spy_ring_fv rtl/nb_pkg.sv rtl/nb_spy_regs.sv rtl/nb_spy_range.sv rtl/nb_spy_capture.sv rtl/nb_spy_readout.sv nb_spy_regs_ref.sv nb_spy_ring_fv.sv
playback: read_slang -D SYNTHESIS -I rtl -G Playback=1 --top nb_spy_ring_fv rtl/nb_pkg.sv rtl/nb_spy_regs.sv rtl/nb_spy_range.sv rtl/nb_spy_capture.sv rtl/nb_spy_playback.sv nb_spy_regs_ref.sv nb_spy_ring_fv.sv
readout_obj: read_slang -D SYNTHESIS -I rtl -G Playback=0 -G DecisionDelay=20 --top nb_spy_ring_fv rtl/nb_pkg.sv rtl/nb_spy_regs.sv rtl/nb_spy_range.sv rtl/nb_spy_capture.sv rtl/nb_spy_readout.sv nb_spy_regs_ref.sv nb_spy_ring_fv.sv
playback_obj: read_slang -D SYNTHESIS -I rtl -G Playback=1 -G DecisionDelay=20 -G PlaybackDueDelay=18 --top nb_spy_ring_fv rtl/nb_pkg.sv rtl/nb_spy_regs.sv rtl/nb_spy_range.sv rtl/nb_spy_capture.sv rtl/nb_spy_playback.sv nb_spy_regs_ref.sv nb_spy_ring_fv.sv
prep -flatten -top nb_spy_ring_fv

[files]
rtl ../rtl
nb_spy_regs_ref.sv
nb_spy_ring_fv.sv
