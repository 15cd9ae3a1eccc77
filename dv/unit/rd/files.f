+incdir+rtl/include
rtl/common/htm_ram_sp.v
rtl/common/htm_ram_1r1w.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
-f rtl/buf/buf.f
-f rtl/rd/rd.f
dv/sva/htm_buf_sva.sv
dv/sva/htm_rd_sva.sv
