rtl/nb_pkg.sv
rtl/nb_rst_sync.sv
rtl/nb_rst_dist.sv
rtl/nb_clk_gate.sv
rtl/nb_ram_sp.sv
rtl/nb_ram_2p.sv
rtl/nb_csr_model.sv
rtl/nb_csr.sv
rtl/nb_mdl.sv
rtl/nb_ttc.sv
rtl/nb_lnk_frame.sv
rtl/nb_lnk_align.sv
rtl/nb_lnk.sv
rtl/nb_sort.sv
rtl/nb_feat_sine.sv
rtl/nb_feat_mht.sv
rtl/nb_feat_pair.sv
rtl/nb_feat.sv
rtl/nb_fsel.sv
rtl/nb_tree_bank.sv
rtl/nb_tree_engine.sv
rtl/nb_tree.sv
rtl/nb_acc_csa.sv
rtl/nb_acc.sv
rtl/nb_dec_delay.sv
rtl/nb_dec.sv
rtl/nb_mon.sv
rtl/nb_spy_regs.sv
rtl/nb_spy_capture.sv
rtl/nb_spy_range.sv
rtl/nb_spy_readout.sv
rtl/nb_spy_playback.sv
rtl/nb_spy.sv
rtl/nb_core.sv
rtl/nb_top_twr.sv
