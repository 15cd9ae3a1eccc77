rtl/qm/htm_qm_entry.v
rtl/qm/htm_qm_flink_bank.v
rtl/qm/htm_qm_flink.v
rtl/qm/htm_qm_table.v
rtl/qm/htm_qm_clink.v
rtl/qm/htm_qm_walk_ctx.v
rtl/qm/htm_qm_walker.v
rtl/qm/htm_qm_walk.v
rtl/qm/htm_qm.v
