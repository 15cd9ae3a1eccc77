+incdir+rtl/include
rtl/common/htm_rst_sync.v
rtl/common/htm_ram_sp.v
rtl/common/htm_ram_1r1w.v
rtl/common/htm_fifo.v
rtl/common/htm_rr_arb.v
-f rtl/ing/ing.f
-f rtl/adm/adm.f
-f rtl/buf/buf.f
-f rtl/qm/qm.f
-f rtl/rd/rd.f
-f rtl/sched/sched.f
-f rtl/drain/drain.f
-f rtl/csr/csr.f
rtl/htm_top.v
