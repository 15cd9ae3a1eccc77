+incdir+rtl/include
rtl/common/htm_rr_arb.v
rtl/common/htm_ram_1r1w.v
-f rtl/sched/sched.f
-f rtl/drain/drain.f
dv/sva/htm_sched_sva.sv
dv/sva/htm_drain_sva.sv
