[tasks]
proof
weak
fault

[options]
proof: mode prove
proof: depth 2
weak: mode prove
weak: depth 2
weak: expect unknown
fault: mode bmc
fault: depth 8
fault: expect fail

[engines]
smtbmc yices

[script]
proof: ! python3 scripts/mutants.py plant m23 -o mutant.v
weak: ! python3 scripts/mutants.py plant m23 -o mutant.v
fault: ! python3 scripts/mutants.py plant m23 --line 241 --old "fetch_req_q[c]  <= 1'b0;" --new "fetch_req_q[c]  <= 1'b1;" -o mutant.v
proof: read_slang -DFORMAL +incdir+rtl/include rtl/common/htm_fifo.v rtl/qm/htm_qm_walker.v mutant.v htm_mutant_m23.sv --top htm_mutant_m23
weak: read_slang -DFORMAL -DWEAK +incdir+rtl/include rtl/common/htm_fifo.v rtl/qm/htm_qm_walker.v mutant.v htm_mutant_m23.sv --top htm_mutant_m23
fault: read_slang -DFORMAL +incdir+rtl/include rtl/common/htm_fifo.v rtl/qm/htm_qm_walker.v mutant.v htm_mutant_m23.sv --top htm_mutant_m23
prep -top htm_mutant_m23
async2sync
memory_map
opt -fast

[files]
scripts/mutants.py scripts/mutants.py
dv/mutants.tsv dv/mutants.tsv
rtl/include/htm_defs.vh rtl/include/htm_defs.vh
rtl/common/htm_fifo.v rtl/common/htm_fifo.v
rtl/qm/htm_qm_walker.v rtl/qm/htm_qm_walker.v
formal/mutants/htm_mutant_m23.sv
