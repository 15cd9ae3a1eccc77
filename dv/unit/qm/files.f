+incdir+rtl/include
rtl/common/htm_ram_sp.v
rtl/common/htm_ram_1r1w.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
-f rtl/qm/qm.f
dv/sva/htm_qm_sva.sv
dv/sva/htm_qm_walk_sva.sv
