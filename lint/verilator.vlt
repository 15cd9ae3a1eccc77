`verilator_config

// Every unit includes the whole shared header and uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/htm_defs.vh" -match "*"

// The synchronizer output is a flop that then drives asynchronous resets.
lint_off -rule SYNCASYNCNET -file "*/htm_rst_sync.v" -match "*"

// Tasks of the top-level testbench are kept out of line and read module variables. Verilator
// then schedules those variables less tightly, which costs speed but not correctness.
lint_off -rule IMPURE -file "*dv/tb/*"
