[tasks]
proof
weak
fault
output

[options]
proof: mode prove
proof: depth 2
weak: mode prove
weak: depth 2
weak: expect unknown
fault: mode bmc
fault: depth 3
fault: expect fail
output: mode bmc
output: depth 3
output: expect fail

[engines]
smtbmc bitwuzla

[script]
proof: ! python3 scripts/mutants.py plant m37 -o mutant.v
output: ! python3 scripts/mutants.py plant m37 -o mutant.v
weak: ! python3 scripts/mutants.py plant m37 -o mutant.v
fault: ! python3 scripts/mutants.py plant m37 --line 403 --old "fe_v_s2  <= 1'b0;" --new "fe_v_s2  <= 1'b1;" -o mutant.v
~output: ! sed -e 's/^module htm_sched (/module htm_sched_mutant (/' -e 's/^  htm_sched_ahead #(/  htm_sched_ahead_mutant #(/' rtl/sched/htm_sched.v > sched_mutant.v
# The output fault is in the load value of the hold counter, because a fault in a reset value of a
# register the cycle-0 assumption equates leaves that assumption without a solution.
output: ! sed -e 's/^module htm_sched (/module htm_sched_mutant (/' -e 's/^  htm_sched_ahead #(/  htm_sched_ahead_mutant #(/' -e "s/sch_hold_cnt_q <= HOLD_CYCLES\[HOLD_W-1:0\];/sch_hold_cnt_q <= {HOLD_W{1'b0}};/" rtl/sched/htm_sched.v > sched_mutant.v
proof: read_slang -DFORMAL +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv --top htm_mutant_m37
# The weak task runs at the reduced build, where its induction fails in a third of the time.
weak: read_slang -DFORMAL -DWEAK +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv -G NUM_PORTS=2 -G NUM_DESTS=2 -G NUM_CELLS=32 -G NUM_BANKS=4 --top htm_mutant_m37
fault: read_slang -DFORMAL +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv --top htm_mutant_m37
# The output task leaves out the invariant asserts, so that only an output compare can fail.
output: read_slang -DFORMAL -DOUTPUTS_ONLY +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv --top htm_mutant_m37
prep -top htm_mutant_m37
async2sync
opt -fast

[files]
scripts/mutants.py scripts/mutants.py
dv/mutants.tsv dv/mutants.tsv
rtl/include/htm_defs.vh rtl/include/htm_defs.vh
rtl/common/htm_ram_1r1w.v rtl/common/htm_ram_1r1w.v
rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_timer.v
rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_alarm.v
rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_tbl.v
rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_ahead.v
rtl/sched/htm_sched_hb.v rtl/sched/htm_sched_hb.v
rtl/sched/htm_sched.v rtl/sched/htm_sched.v
formal/mutants/htm_mutant_m37.sv
