[tasks]
bmc

[options]
mode bmc
depth 16
timeout 600

[engines]
abc bmc3

[script]
read_slang -DFORMAL +incdir+include htm_ram_sp.v htm_fifo.v htm_rr_arb.v htm_qm_clink.v htm_qm_walk_ctx.v htm_qm_walker.v htm_qm_walk.v htm_formal_walk_progress.sv --top htm_formal_walk_progress
prep -top htm_formal_walk_progress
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
rtl/qm/htm_qm_clink.v
rtl/qm/htm_qm_walk_ctx.v
rtl/qm/htm_qm_walker.v
rtl/qm/htm_qm_walk.v
formal/htm_formal_walk_progress.sv
