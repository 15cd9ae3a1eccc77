+incdir+rtl/include
rtl/common/htm_ram_sp.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
rtl/qm/htm_qm_entry.v
rtl/qm/htm_qm_flink_bank.v
rtl/qm/htm_qm_flink.v
rtl/qm/htm_qm_table.v
formal/htm_formal_qm_order.sv
dv/sva/htm_formal_qm_order_sva.sv
