+incdir+rtl/include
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
dv/sva/htm_formal_drain_progress_sva.sv
