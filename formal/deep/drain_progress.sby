[tasks]
bmc

[options]
mode bmc
depth 26
timeout 3600

[engines]
abc bmc3

[script]
read_slang -DFORMAL +incdir+include htm_drain_add.v htm_drain_need.v htm_drain_recip.v htm_drain_mult.v htm_drain_wire.v htm_drain_list.v htm_drain_room.v htm_drain_select.v htm_drain_uplink.v htm_formal_drain_progress.sv -G DL_W=8 -G SMALL_LENGTHS=1 -G STEP_MIN=2 -G STEP_MAX=3 --top htm_formal_drain_progress
prep -flatten -top htm_formal_drain_progress
async2sync
opt -fast
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt -fast

[files]
include/htm_defs.vh rtl/include/htm_defs.vh
rtl/drain/htm_drain_add.v
rtl/drain/htm_drain_need.v
rtl/drain/htm_drain_recip.v
rtl/drain/htm_drain_mult.v
rtl/drain/htm_drain_wire.v
rtl/drain/htm_drain_list.v
rtl/drain/htm_drain_room.v
rtl/drain/htm_drain_select.v
rtl/drain/htm_drain_uplink.v
formal/htm_formal_drain_progress.sv
