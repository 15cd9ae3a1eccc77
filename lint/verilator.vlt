`verilator_config

// Every unit includes the whole shared header and uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/htm_defs.vh" -match "*"

// The synchronizer output is a flop that then drives asynchronous resets.
lint_off -rule SYNCASYNCNET -file "*/htm_rst_sync.v" -match "*"
