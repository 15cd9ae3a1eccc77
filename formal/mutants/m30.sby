[tasks]
proof
unmasked

[options]
mode bmc
depth 1
unmasked: expect fail

[engines]
smtbmc bitwuzla

[script]
! python3 scripts/mutants.py plant m30 -o mutant.v
! sed -e 's/^module htm_mutant_m30 (/module htm_mutant_m30_mutant (/' -e 's/^  htm_drain_uplink #(/  htm_drain_uplink_mutant #(/' htm_mutant_m30.v > wrapper_mutant.v
! printf 'start_ok_seq\nu_uplink.upl_start_ok_seq\n' > unmatched.txt

# ORIGINAL
proof: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v rtl/drain/htm_drain_uplink.v htm_mutant_m30.v --top htm_mutant_m30
unmasked: read_slang -DFORMAL -DUNMASKED +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v rtl/drain/htm_drain_uplink.v htm_mutant_m30.v --top htm_mutant_m30
proc
flatten
memory_map
async2sync
setundef -zero -init
# The loop integers c, d and j of htm_drain_select are driven by several processes with different final
# values and read by none. Their drivers are cut, because two drivers of one net make the SAT model
# contradictory. Signals without a reader are then removed, so that they are not compared.
connect -unset u_uplink.u_select.c
connect -unset u_uplink.u_select.d
connect -unset u_uplink.u_select.j
opt_clean
check -assert
rename htm_mutant_m30 gold
design -stash gold

# FAULTED COPY
proof: read_slang -DFORMAL +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v mutant.v wrapper_mutant.v --top htm_mutant_m30_mutant
unmasked: read_slang -DFORMAL -DUNMASKED +incdir+rtl/include rtl/drain/htm_drain_add.v rtl/drain/htm_drain_mult.v rtl/drain/htm_drain_recip.v rtl/drain/htm_drain_need.v rtl/drain/htm_drain_wire.v rtl/drain/htm_drain_room.v rtl/drain/htm_drain_list.v rtl/drain/htm_drain_select.v mutant.v wrapper_mutant.v --top htm_mutant_m30_mutant
proc
flatten
memory_map
async2sync
setundef -zero -init
connect -unset u_uplink.u_select.c
connect -unset u_uplink.u_select.d
connect -unset u_uplink.u_select.j
opt_clean
check -assert
rename htm_mutant_m30_mutant gate
design -stash gate

# EQUIVALENCE
# Every named signal of the two copies gets an equiv cell. The faulted register is left out, and the
# wrapper shows it only while upl_start_ok is set.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist unmatched.txt gold gate miter
hierarchy -top miter

# Identical logic of the two copies is shared, which proves most equiv cells by structure. Flip-flops are
# not merged, so that no register pair is taken as equal beyond the named ones.
setattr -set keep 1 t:$equiv
opt_merge t:$*ff* %n
opt_clean
equiv_simple -seq 1
equiv_status

# The proof ends at this gate, so the solver gets the miter without cells.
proof: equiv_status -assert
proof: delete t:*

# UNMASKED CONTROL
# Only the port bits may stay unproven. They become assertions, and the solver must find the reset trace.
unmasked: equiv_remove
unmasked: select -assert-any t:$equiv
unmasked: select -assert-none t:$equiv w:upl_start_ok_seq %ci1 %d
unmasked: techmap -map equiv_assert.il t:$equiv

[file equiv_assert.il]
module \$equiv
  wire input 1 \A
  wire input 2 \B
  wire output 3 \Y
  wire \same
  cell $eq \compare
    parameter \A_SIGNED 0
    parameter \B_SIGNED 0
    parameter \A_WIDTH 1
    parameter \B_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A \A
    connect \B \B
    connect \Y \same
  end
  cell $assert \check
    connect \A \same
    connect \EN 1'1
  end
  connect \Y \A
end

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
