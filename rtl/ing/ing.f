rtl/ing/htm_ing_seg.v
rtl/ing/htm_ing_port.v
rtl/ing/htm_ing_log.v
rtl/ing/htm_ing_spare.v
rtl/ing/htm_ing_flist.v
rtl/ing/htm_ing_free.v
rtl/ing/htm_ing.v
