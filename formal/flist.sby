[tasks]
bmc

[options]
mode bmc
depth 10
timeout 1700

[engines]
abc bmc3

[script]
read_slang -DFORMAL +incdir+include htm_ram_sp.v htm_ram_1r1w.v htm_fifo.v htm_ing_log.v htm_ing_spare.v htm_ing_flist.v htm_ing_free.v htm_formal_flist.sv --top htm_formal_flist
prep -top htm_formal_flist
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
rtl/common/htm_ram_1r1w.v
rtl/common/htm_fifo.v
rtl/ing/htm_ing_log.v
rtl/ing/htm_ing_spare.v
rtl/ing/htm_ing_flist.v
rtl/ing/htm_ing_free.v
formal/htm_formal_flist.sv
