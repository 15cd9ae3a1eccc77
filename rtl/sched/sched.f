rtl/sched/htm_sched_timer.v
rtl/sched/htm_sched.v
