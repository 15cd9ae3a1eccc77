# Command lines of the team's simulator (Poppy), synthesis tool (gatesyn),
# router (laypnr) and equivalence checker (eqcheck). Included by the Makefile.

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

TEAM_TOOLS := $(POPPY) $(GATESYN) $(LAYPNR) $(EQCHECK)

# SIMULATION
# $(call sim_run,FILES,TOP,SEED,PARAMS,PLUSARGS,CACHE): compile and run one test, four-state.
# Runs of one build share the compiled design through the cache folder. With STOP_ON_ERROR=1
# a run ends at its first error, which is all the mutant flow needs to know.
sim_run = $(POPPY) sim --cache $(6) --timescale 1ns/1ps +incdir+rtl/include $(1) --top $(2) \
  --seed $(3) $(if $(filter 1,$(STOP_ON_ERROR)),--stop-after-errors 1) $(4) $(5)

# $(call gls_run,FILES,TOP,SEED,PARAMS,PLUSARGS,CACHE,END_FILE): one test on a netlist, four-state
# from unknown register values, with the specify blocks of the cell models off (no timing checks).
# END_FILE gets the simulated time at the end, which $(call gls_end_ns,END_FILE) prints in ns.
GLS_THREADS ?= 2
gls_run = $(POPPY) sim --cache $(6) --threads $(GLS_THREADS) --timescale 1ns/1ps -nospecify \
  +define+HTM_GLS +incdir+rtl/include --status $(7) --status-ended $(1) --top $(2) --seed $(3) $(4) $(5)
gls_end_ns = awk '$$1 == "finish" {printf "%.0f", $$2 / 1000}' $(1)

# $(call sim_lint,FILES,TOP,PARAMS): elaborate only
sim_lint = $(POPPY) sim --lint-only --timescale 1ns/1ps +incdir+rtl/include $(1) --top $(2) $(3)

# ELABORATION CHECK
# Macros are black boxes, declared by their simulation models.
ELAB_MODELS := $(wildcard dv/models/*.v)
ELAB_MACROS := $(basename $(notdir $(wildcard dv/models/fake*.v)))
elab_run = $(GATESYN) lint --top $(SYN_TOP) --rules chip --no-latches --portable \
  -f $(1) $(addprefix --ours ,$(ELAB_MODELS)) $(addprefix --blackbox ,$(ELAB_MACROS))

# SYNTHESIS
SYN_THREADS ?= $(shell nproc)
SYN_EFFORT ?= high
SYN_PARAMS ?=
# $(call synth_run,FILE_LIST,OUT_DIR[,TOP,SDC])
synth_run = SYN_TOP=$(or $(3),$(SYN_TOP)) SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) SYN_DONT_USE='$(SYN_DONT_USE)' SYN_PARAMS='$(SYN_PARAMS)' \
  $(GATESYN) tools/synth.tcl $(1) $(or $(4),$(SYN_SDC)) $(2) $(SYN_LIBS) $(SYN_MACRO_LIBS)

# VERSIONS
tool_versions = for tool in $(TEAM_TOOLS); do $$tool --version | head -n 1; done
