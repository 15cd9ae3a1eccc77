[tasks]
proof
unmasked
killed

[options]
mode prove
depth 2
unmasked: expect fail
killed: expect fail

[engines]
smtbmc bitwuzla

[script]
proof: ! python3 scripts/mutants.py plant m30 -o mutant.v
unmasked: ! python3 scripts/mutants.py plant m30 -o mutant.v
killed: ! python3 scripts/mutants.py plant m09 -o mutant.v
! sed -e 's/^module htm_mutant_m30 (/module htm_mutant_m30_mutant (/' -e 's/^  htm_drain_uplink #(/  htm_drain_uplink_mutant #(/' htm_mutant_m30.v > wrapper_mutant.v
! printf 'start_ok_seq\nu_uplink.upl_start_ok_seq\n' > unmatched.txt

proof: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v rtl/drain/htm_drain_uplink.v htm_mutant_m30.v --top htm_mutant_m30
unmasked: read_slang -DFORMAL -DUNMASKED +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v rtl/drain/htm_drain_uplink.v htm_mutant_m30.v --top htm_mutant_m30
killed: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v rtl/drain/htm_drain_uplink.v htm_mutant_m30.v --top htm_mutant_m30
proc
flatten
memory_map
async2sync
# Both copies power up equal, and the reset is a free input.
setundef -zero -init
rename htm_mutant_m30 gold
design -stash gold

proof: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v mutant.v wrapper_mutant.v --top htm_mutant_m30_mutant
unmasked: read_slang -DFORMAL -DUNMASKED +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v mutant.v wrapper_mutant.v --top htm_mutant_m30_mutant
killed: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v mutant.v wrapper_mutant.v --top htm_mutant_m30_mutant
proc
flatten
memory_map
async2sync
setundef -zero -init
rename htm_mutant_m30_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
# Every named signal of the two copies is asserted equal, which is the invariant of the induction.
# The faulted register is left out, and the wrapper shows it only while upl_start_ok is set.
equiv_make -make_assert -blacklist unmatched.txt gold gate miter
hierarchy -top miter
opt -fast

[files]
scripts/mutants.py scripts/mutants.py
dv/mutants.tsv dv/mutants.tsv
rtl/include/htm_defs.vh rtl/include/htm_defs.vh
rtl/drain/htm_drain_add.v rtl/drain/htm_drain_add.v
rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_mult.v
rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_recip.v
rtl/drain/htm_drain_need.v rtl/drain/htm_drain_need.v
rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_wire.v
rtl/drain/htm_drain_room.v rtl/drain/htm_drain_room.v
rtl/drain/htm_drain_list.v rtl/drain/htm_drain_list.v
rtl/drain/htm_drain_select.v rtl/drain/htm_drain_select.v
rtl/drain/htm_drain_uplink.v rtl/drain/htm_drain_uplink.v
formal/mutants/htm_mutant_m30.v
