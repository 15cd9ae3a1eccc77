rtl/sched/htm_sched_timer.v
rtl/sched/htm_sched_alarm.v
rtl/sched/htm_sched_tbl.v
rtl/sched/htm_sched_ahead.v
rtl/sched/htm_sched_hb.v
rtl/sched/htm_sched.v
