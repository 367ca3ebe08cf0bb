[tasks]
latency_obj obj latency
order_obj obj order
epoch_obj obj epoch
latency_twr twr latency
order_twr twr order
epoch_twr twr epoch
reach_obj obj reach
reach_twr twr reach

[options]
latency: mode prove
order: mode prove
epoch: mode prove
reach: mode bmc
reach: depth 90
reach: expect fail

[engines]
latency: abc pdr
order: abc pdr
epoch: abc pdr
reach: abc bmc3

[script]
latency_obj: read_slang -D SYNTHESIS -D FV_CORE_LATENCY -I rtl -G Build=nb_pkg::BuildObject -G NumTrees=4 --top nb_core_fv -f rtl/nb_obj.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
order_obj: read_slang -D SYNTHESIS -D FV_CORE_ORDER -I rtl -G Build=nb_pkg::BuildObject -G NumTrees=4 --top nb_core_fv -f rtl/nb_obj.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
epoch_obj: read_slang -D SYNTHESIS -D FV_CORE_EPOCH -I rtl -G Build=nb_pkg::BuildObject -G NumTrees=4 --top nb_core_fv -f rtl/nb_obj.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
latency_twr: read_slang -D SYNTHESIS -D FV_CORE_LATENCY -I rtl -G Build=nb_pkg::BuildTower -G NumTrees=4 --top nb_core_fv -f rtl/nb_twr.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
order_twr: read_slang -D SYNTHESIS -D FV_CORE_ORDER -I rtl -G Build=nb_pkg::BuildTower -G NumTrees=4 --top nb_core_fv -f rtl/nb_twr.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
epoch_twr: read_slang -D SYNTHESIS -D FV_CORE_EPOCH -I rtl -G Build=nb_pkg::BuildTower -G NumTrees=4 --top nb_core_fv -f rtl/nb_twr.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
reach_obj: read_slang -D SYNTHESIS -D FV_CORE_REACH -I rtl -G Build=nb_pkg::BuildObject -G NumTrees=4 --top nb_core_fv -f rtl/nb_obj.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
reach_twr: read_slang -D SYNTHESIS -D FV_CORE_REACH -I rtl -G Build=nb_pkg::BuildTower -G NumTrees=4 --top nb_core_fv -f rtl/nb_twr.f nb_cells_fv.sv nb_core_flight.sv nb_core_check.sv nb_core_fv.sv
hierarchy -top nb_core_fv
cutpoint -blackbox
cutpoint w:u_core.event_payload w:u_core.feature_vector w:u_core.leaf w:u_core.leaf_class w:u_core.score
cutpoint w:u_core.u_dec.word w:u_core.u_dec.accept w:u_core.u_dec.due w:u_core.u_dec.cut_score_q
prep -flatten -top nb_core_fv

[files]
rtl ../rtl
nb_cells_fv.sv
nb_core_flight.sv
nb_core_check.sv
nb_core_fv.sv
