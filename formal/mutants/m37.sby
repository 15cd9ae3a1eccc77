[tasks]
proof
weak

[options]
proof: mode prove
proof: depth 2
weak: mode prove
weak: depth 2
weak: expect unknown

[engines]
smtbmc bitwuzla

[script]
proof: ! python3 scripts/mutants.py plant m37 -o mutant.v
proof: ! sed -e 's/^module htm_sched (/module htm_sched_mutant (/' -e 's/^  htm_sched_ahead #(/  htm_sched_ahead_mutant #(/' rtl/sched/htm_sched.v > sched_mutant.v
weak: ! python3 scripts/mutants.py plant m37 -o mutant.v
weak: ! sed -e 's/^module htm_sched (/module htm_sched_mutant (/' -e 's/^  htm_sched_ahead #(/  htm_sched_ahead_mutant #(/' rtl/sched/htm_sched.v > sched_mutant.v
proof: read_slang -DFORMAL +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv --top htm_mutant_m37
weak: read_slang -DFORMAL -DWEAK +incdir+rtl/include rtl/common/htm_ram_1r1w.v rtl/sched/htm_sched_timer.v rtl/sched/htm_sched_alarm.v rtl/sched/htm_sched_tbl.v rtl/sched/htm_sched_ahead.v rtl/sched/htm_sched_hb.v rtl/sched/htm_sched.v mutant.v sched_mutant.v htm_mutant_m37.sv --top htm_mutant_m37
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
