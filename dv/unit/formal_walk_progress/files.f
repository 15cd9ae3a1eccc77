+incdir+rtl/include
rtl/common/htm_ram_sp.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
rtl/qm/htm_qm_clink.v
rtl/qm/htm_qm_walk_ctx.v
rtl/qm/htm_qm_walker.v
rtl/qm/htm_qm_walk.v
formal/htm_formal_walk_progress.sv
dv/sva/htm_formal_walk_progress_sva.sv
