#!/bin/sh
# Job file of the equivalence checker: the top, then the libraries. Inputs lie in in/ below the
# folder where the checker runs.
top=$1
shift
libs=$(for lib in "$@"; do printf "'%s', " "$lib"; done | sed 's/, $//')
cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: ${EQ_BUDGET_S:-1800}
threads: ${EQ_THREADS:-3}
budget_rss_gb: ${EQ_MEM_GB:-8}
JOB

# Reset state
# EQ_RESET lists inputs held through the reset, such as rst_n=0. The per-unit jobs name none.
if [ -n "$EQ_RESET" ]; then
  reset=$(for pin in $EQ_RESET; do printf "%s: %s, " "${pin%%=*}" "${pin#*=}"; done | sed 's/, $//')
  echo "reset: {$reset}"
  echo "reset_cycles: ${EQ_RESET_CYCLES:-4}"
fi

# Registers that no reset sets
# EQ_UNSET names what such registers of the candidate may power up as, for a unit whose data registers
# have no reset by design.
if [ -n "$EQ_UNSET" ]; then
  echo "unset_registers: $EQ_UNSET"
fi
