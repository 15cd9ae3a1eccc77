+incdir+rtl/include
+incdir+rtl/common/asap7
rtl/common/asap7/htm_ram_sp.v
rtl/common/asap7/htm_ram_sp_tiles.v
rtl/common/asap7/htm_ram_sp_macro.v
rtl/common/asap7/htm_ram_1r1w.v
rtl/common/asap7/htm_ram_1r1w_tiles.v
rtl/common/asap7/htm_ram_1r1w_macro.v
-f dv/models/models.f
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
-f rtl/buf/buf.f
-f rtl/rd/rd.f
dv/sva/htm_buf_sva.sv
dv/sva/htm_rd_sva.sv
