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
# The test flow keeps one run per core, so each run compiles and simulates on one thread. More
# threads cost about a quarter more CPU time and gain no wall time in a full pool.
POPPY_THREADS ?= 1
sim_run = $(POPPY) sim --threads $(POPPY_THREADS) --build-threads $(POPPY_THREADS) --cache $(6) \
  --timescale 1ns/1ps +incdir+rtl/include $(1) --top $(2) \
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
SYN_THREADS ?= 3
SYN_EFFORT ?= high
SYN_PARAMS ?=
# Progress notes that synthesis may write between the lines of a report section
SYN_LOG_NOTE := ^Note: \[[A-Z]+-[0-9]+\] 
# $(call synth_run,FILE_LIST,OUT_DIR[,TOP,SDC,KEEP,BLACKBOX]): KEEP names modules built once and kept as
# modules, BLACKBOX the units that stay instances because they are built in runs of their own.
synth_run = env SYN_TOP=$(or $(3),$(SYN_TOP)) SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
  SYN_DONT_USE='$(SYN_DONT_USE)' SYN_PARAMS='$(SYN_PARAMS)' SYN_STAGES='$(SYN_STAGES)' SYN_KEEP='$(5)' \
  SYN_BLACKBOX='$(6)' $(GATESYN) tools/synth.tcl $(1) $(or $(4),$(SYN_SDC)) $(2) $(SYN_LIBS) $(SYN_MACRO_LIBS)

# $(call assemble_run,SDC_FILES,NETLISTS): the whole block timed from the netlists of its parts, as written
assemble_run = env SYN_TOP=$(SYN_TOP) SYN_THREADS=$(SYN_THREADS) \
  $(GATESYN) tools/assemble.tcl $(1) -- $(2) -- $(SYN_LIBS) $(SYN_MACRO_LIBS)

# VERSIONS
tool_versions = for tool in $(TEAM_TOOLS); do $$tool --version | head -n 1; done

# LAYOUT
# $(call pnr_run,CONFIG,WORK_DIR,UNIT): the stock OpenROAD flow with the router in place of openroad, from a
# netlist of synthesis. The flow's own synthesis stage only copies that netlist.
# A unit's neighbours hang off the same balanced tree, so the virtual clock of its ports takes the
# arrival of the unit's own tree at its registers (align_virtual_clocks -follow), at each corner in a
# mode of its own (tools/align_ports.tcl; tools/align_ports_cts.tcl at the tree step). With fixed latencies
# the 192 macros of htm_ing gave a tree so much deeper that 16,899 endpoints missed hold.
# The flow's variable for it is not read here, so a hook runs the command before each step.
PNR_ALIGN_STEPS := FLOORPLAN GLOBAL_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
pnr_run = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  $(if $(filter-out htm_top,$(3)),$(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(abspath tools/align_ports$(if $(filter CTS,$(step)),_cts).tcl)))

# EQUIVALENCE
# Wall-clock budget of one proof in seconds
EQ_BUDGET_S ?= 1800
EQ_THREADS ?= 3
EQ_MEM_GB ?= 8
# Inputs held through the reset, such as rst_n=0, and the ticks they are held for
EQ_RESET ?=
EQ_RESET_CYCLES ?= 4
# $(call eq_run,FILE_LIST,TOP,NETLIST,STAGES,DIR[,PARAMS]): a reference of the RTL, with PARAMS such as
# NUM_PORTS=2 on its top, and the proof of NETLIST against it, guided by the stages of its synthesis.
# The checker wants its inputs one folder below the one it runs in, and only exit 0 is a pass.
eq_run = rm -rf $(5) && mkdir -p $(5)/in && \
  $(GATESYN) ref --top $(2) $(addprefix -G ,$(6)) $(addprefix --lib ,$(SYN_LIBS) $(SYN_MACRO_LIBS)) -o $(5)/in/ref.v \
    --findings $(5)/in/findings.txt -f $(1) && \
  cp $(3) $(5)/in/net.v && cp -r $(4) $(5)/in/stages && \
  EQ_BUDGET_S=$(EQ_BUDGET_S) EQ_THREADS=$(EQ_THREADS) EQ_MEM_GB=$(EQ_MEM_GB) \
    EQ_RESET='$(EQ_RESET)' EQ_RESET_CYCLES=$(EQ_RESET_CYCLES) EQ_UNSET='$(EQ_UNSET)' sh tools/eq_job.sh $(2) $(SYN_LIBS) $(SYN_MACRO_LIBS) > $(5)/job.yaml && \
  cd $(5) && $(EQCHECK) --config job.yaml
