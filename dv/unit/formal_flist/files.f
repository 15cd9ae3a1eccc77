+incdir+rtl/include
rtl/common/htm_ram_sp.v
rtl/common/htm_ram_1r1w.v
rtl/common/htm_fifo.v
rtl/ing/htm_ing_log.v
rtl/ing/htm_ing_spare.v
rtl/ing/htm_ing_flist.v
rtl/ing/htm_ing_free.v
formal/htm_formal_flist.sv
dv/sva/htm_formal_flist_sva.sv
