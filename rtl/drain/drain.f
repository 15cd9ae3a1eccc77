rtl/drain/htm_drain_add.v
rtl/drain/htm_drain_need.v
rtl/drain/htm_drain_recip.v
rtl/drain/htm_drain_mult.v
rtl/drain/htm_drain_pkt_sums.v
rtl/drain/htm_drain_wire.v
rtl/drain/htm_drain_list.v
rtl/drain/htm_drain_room.v
rtl/drain/htm_drain_select.v
rtl/drain/htm_drain_uplink.v
rtl/drain/htm_drain_pkt.v
rtl/drain/htm_drain_fence.v
rtl/drain/htm_drain.v
