[tasks]
bmc

[options]
mode bmc
depth 9
timeout 1700

[engines]
abc bmc3

[script]
read_slang -DFORMAL +incdir+include htm_ram_sp.v htm_fifo.v htm_rr_arb.v htm_qm_entry.v htm_qm_flink_bank.v htm_qm_flink.v htm_qm_table.v htm_formal_qm_order.sv --top htm_formal_qm_order
prep -top htm_formal_qm_order
async2sync
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
include/htm_defs.vh rtl/include/htm_defs.vh
rtl/common/htm_ram_sp.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
rtl/qm/htm_qm_entry.v
rtl/qm/htm_qm_flink_bank.v
rtl/qm/htm_qm_flink.v
rtl/qm/htm_qm_table.v
formal/htm_formal_qm_order.sv
