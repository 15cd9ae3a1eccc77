# Lint, test, elaboration and synthesis of Hartland-TM. Tool command lines are in tools/tools.mk.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
NPROC := $(shell nproc)
BUILD ?= build
export BUILD

include syn/asap7.mk
include tools/tools.mk
include dv/model/model.mk

TESTFLOW := python3 scripts/testflow.py
FLATTEN := python3 scripts/flatten_f.py
# Wall-clock limits in seconds: one test run, one model build, one lint job, one proof, the
# elaboration check and the coverage merge
TEST_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 3600
LINT_TIMEOUT ?= 1800
FORMAL_TIMEOUT ?= 1800
ELAB_TIMEOUT ?= 900
COVERAGE_TIMEOUT ?= 900
export TEST_TIMEOUT BUILD_TIMEOUT
LIMIT = timeout --kill-after=30
# $(call timed,STEP,JOB): prefix that records the wall and CPU time of one job of a CI step
timed = $(TESTFLOW) timed --step $(1) --name $(2) --

.PHONY: all ci check-tools lint lint-prepare lint-report test test-prepare test-report test-one elab synth synth-unit synth-time clean
all: ci

OPEN_TOOLS := verilator verilator_coverage slang verible-verilog-format sby timeout
VERILATOR_VERSION := 5.052

check-tools:
	@missing=0; \
	for tool in $(TEAM_TOOLS) $(OPEN_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; missing=1; }; \
	done; \
	verilator --version 2>/dev/null | grep -q "^Verilator $(VERILATOR_VERSION) " \
	  || { echo "Verilator $(VERILATOR_VERSION) is not first on PATH"; missing=1; }; \
	exit $$missing

# CI
# Lint jobs, proofs, model builds and test runs share one pool of jobs, the model builds first
# because the top-level ones are the longest. Every step runs, and the target fails if any of
# them did. Every job records its wall and CPU time under $(BUILD)/steps, and the table of
# the steps is printed at the end.
CI_STEPS := lint-report test-report coverage elab formal-report mutants-report

ci: check-tools
	@rm -rf $(BUILD)/steps $(BUILD)/mutants/proofs
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory lint-prepare test-prepare formal-prepare; \
	mkdir -p $(BUILD)/mutants/proofs; \
	$(MAKE) --no-print-directory -k -j$(NPROC) -f Makefile -f $(BUILD)/test/runs.mk \
	  test-models $(MUTANT_PROOF_STATUS) $(LINT_OK) $(FORMAL_OK) test-runs > $(BUILD)/ci-jobs.log 2>&1 || true; \
	echo "ci: lint, proof and test jobs took $$(($$(date +%s) - start)) s"
	@status=0; \
	for step in $(CI_STEPS); do \
	  $(call timed,$$step,$$step) $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	$(TESTFLOW) steps; \
	exit $$status

# LINT
LINT_VLT := lint/verilator.vlt
SVA_FILES := $(sort $(wildcard dv/sva/*.sv))
UNIT_TBS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f)))))

# Shipped builds: name and parameter overrides
LINT_BUILDS := default p4 p16 p12
LINT_PARAMS_default := NUM_PORTS=8 NUM_DESTS=64 NUM_CELLS=32768
LINT_PARAMS_p4 := NUM_PORTS=4 NUM_DESTS=16 NUM_CELLS=4096
LINT_PARAMS_p16 := NUM_PORTS=16 NUM_DESTS=128 NUM_CELLS=32768
LINT_PARAMS_p12 := NUM_PORTS=12 NUM_CELLS=4096

LINT_JOBS := $(foreach b,$(LINT_BUILDS),vl-$(b)) vl-synth-view $(foreach b,$(LINT_BUILDS),slang-$(b))
LINT_JOBS += $(if $(SVA_FILES),$(foreach b,$(LINT_BUILDS),slang-sva-$(b)))
LINT_JOBS += $(if $(wildcard dv/tb/tb.f),slang-tb)
LINT_JOBS += $(foreach u,$(UNIT_TBS),slang-unit-$(u))

LINT_OK := $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(LINT_JOBS)))

lint: lint-prepare
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(LINT_OK) > $(BUILD)/lint/jobs.log 2>&1 || true
	@$(MAKE) --no-print-directory lint-report

lint-prepare:
	@rm -rf $(BUILD)/lint && mkdir -p $(BUILD)/lint

lint-report:
	@failed=0; \
	for job in $(LINT_JOBS); do \
	  if [ -f $(BUILD)/lint/$$job.ok ]; then echo "PASS lint $$job"; \
	  else echo "FAIL lint $$job ($(BUILD)/lint/$$job.log)"; failed=1; fi; \
	done; \
	if [ $$failed = 1 ]; then echo "lint failed"; exit 1; fi

# Verilator lint of the whole block takes up to about 7 GB at 16 ports, so its jobs run one at a time
$(BUILD)/lint/vl-%.ok:
	$(call timed,lint,vl-$*) flock $(BUILD)/lint/verilator.lock $(LIMIT) $(LINT_TIMEOUT) verilator --lint-only -Wall $(LINT_VLT) -f rtl/htm.f --top-module htm_top \
	  $(addprefix -G,$(LINT_PARAMS_$*)) > $(BUILD)/lint/vl-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-%.ok:
	$(call timed,lint,slang-$*) $(LIMIT) $(LINT_TIMEOUT) slang -Werror -f rtl/htm.f --top htm_top $(addprefix -G ,$(LINT_PARAMS_$*)) \
	  > $(BUILD)/lint/slang-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-sva-%.ok:
	$(call timed,lint,slang-sva-$*) $(LIMIT) $(LINT_TIMEOUT) slang -Werror -f rtl/htm.f $(SVA_FILES) --top htm_top $(addprefix -G ,$(LINT_PARAMS_$*)) \
	  > $(BUILD)/lint/slang-sva-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-tb.ok:
	$(call timed,lint,slang-tb) $(LIMIT) $(LINT_TIMEOUT) slang -Werror --timescale 1ns/1ps -f rtl/htm.f $(SVA_FILES) -f dv/tb/tb.f --top tb_htm_top \
	  > $(BUILD)/lint/slang-tb.log 2>&1
	@touch $@

$(BUILD)/lint/slang-unit-%.ok:
	$(call timed,lint,slang-unit-$*) $(LIMIT) $(LINT_TIMEOUT) slang -Werror --timescale 1ns/1ps +incdir+rtl/include $$($(TESTFLOW) unit-bench $*) \
	  > $(BUILD)/lint/slang-unit-$*.log 2>&1
	@touch $@

# The synthesis view: macro-mapped RAM wrappers and the macro models
$(BUILD)/lint/vl-synth-view.ok: $(BUILD)/syn/htm_syn.f
	$(call timed,lint,vl-synth-view) flock $(BUILD)/lint/verilator.lock $(LIMIT) $(LINT_TIMEOUT) verilator --lint-only -Wall $(LINT_VLT) -f $< dv/models/*.v --top-module htm_top \
	  > $(BUILD)/lint/vl-synth-view.log 2>&1
	@touch $@

# SYNTHESIS FILE LIST
# rtl/htm.f flattened, with the wrappers of rtl/common/asap7 in place of the behavioural ones
.PHONY: $(BUILD)/syn/htm_syn.f
$(BUILD)/syn/htm_syn.f:
	@mkdir -p $(dir $@)
	$(FLATTEN) rtl/htm.f --overlay rtl/common/asap7 -o $@

# TESTS
TEST_SOURCES := $(shell find rtl dv lint -type f 2>/dev/null)

test: test-prepare
	@$(MAKE) --no-print-directory -k -j$(NPROC) -f Makefile -f $(BUILD)/test/runs.mk test-models test-runs || true
	@$(MAKE) --no-print-directory test-report

test-prepare:
	@rm -rf $(BUILD)/test/run && mkdir -p $(BUILD)/test/run
	@$(TESTFLOW) rules $(BUILD)/test/runs.mk

test-report:
	@$(TESTFLOW) summary

# One run by name, such as RUN=top.smoke.sim; a Verilator model builds with VL_JOBS jobs
VL_JOBS ?= 4
test-one:
	@test -n "$(RUN)" || { echo "give RUN=<run name>"; exit 1; }
	@mkdir -p $(BUILD)/test/run && rm -f $(BUILD)/test/run/$(RUN).status
	@$(TESTFLOW) rules $(BUILD)/test/runs.mk
	@$(MAKE) --no-print-directory -j$(VL_JOBS) -f Makefile -f $(BUILD)/test/runs.mk $(BUILD)/test/run/$(RUN).status
	@grep -q '^PASS' $(BUILD)/test/run/$(RUN).status

# $(call vl_build,FILES,TOP,PARAMS,DIR[,CXX_OPT]): one model for random initial state, with
# line, branch and user coverage on, so the test models are the coverage models too.
# Verilator writes the C++ only, and the compile is a sub-make that takes its jobs from the
# pool, so the builds and runs of CI never run more than NPROC jobs together.
# Models whose runs are long (VL_OPTIMIZED, by unit or top) have their run code compiled at
# -O1, which runs about 2.7 times faster than -O0 for about twice the compile time. The others
# are compiled at -O0. Every task of the top-level testbench must stay out of line
# (no_inline_task), or the test sequences become one C++ function that takes over half an
# hour at -O1.
VL_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VL_CXX_OPT_RUN := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_OPTIMIZED := top qm drain
VL_COVERAGE := --coverage-line --coverage-user
# Verilator looks for an include only on the path, never beside the file that includes it, so
# the folder of the macro wrappers is on the path for the benches that test them.
VL_INCDIRS := +incdir+rtl/include +incdir+rtl/common/asap7
vl_build = verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps $(VL_INCDIRS) $(LINT_VLT) $(1) --top-module $(2) $(3) \
  $(VL_COVERAGE) --Mdir $(4) && $(MAKE) --no-print-directory -C $(4) -f V$(2).mk $(or $(5),$(VL_CXX_OPT))
# $(call vl_run,MODEL,SEED,PLUSARGS)
# A Verilator model stops at its first $error unless the error limit is raised, which would leave
# every later check of a failing run unrun, so the limit is set far above any count of checks.
vl_run = $(1) +verilator+rand+reset+2 +verilator+seed+$(2) +verilator+error+limit+1000000 $(3)

# ELABORATION
elab: $(BUILD)/syn/htm_syn.f
	@mkdir -p $(BUILD)/elab
	@$(LIMIT) $(ELAB_TIMEOUT) $(call elab_run,$<) > $(BUILD)/elab/elab.log 2>&1 \
	  && echo "PASS elab ($(BUILD)/elab/elab.log)" \
	  || { cat $(BUILD)/elab/elab.log; echo "FAIL elab ($(BUILD)/elab/elab.log)"; exit 1; }

# SYNTHESIS
# The whole block is too large for one run within memory, so each unit is synthesized alone with the
# unit budgets of syn/unit.sdc, the top level around them with the units as black boxes, and the
# netlists are then joined and timed together with the constraints of the block.
SYN_UNITS := htm_ing htm_adm htm_buf htm_qm htm_rd htm_sched htm_drain htm_csr
# The 512 queue entries of htm_qm are one module built once. Flat, the unit alone passed 8.7 GB.
SYN_KEEP_htm_qm := htm_qm_entry
SYN_MEM_GB ?= 9
SYN_TIMEOUT ?= 5400
# $(call guard,NAME,SECONDS): stops a job past SYN_MEM_GB of memory or a wall-clock limit
guard = python3 scripts/run_limited.py --mem-gb $(SYN_MEM_GB) --timeout $(2) --name "$(1)" --

synth: $(BUILD)/syn/htm_syn.f
	@for lib in $(SYN_LIBS) $(SYN_MACRO_LIBS); do \
	  [ -f $$lib ] || { echo "missing library $$lib"; exit 1; }; done
	@rm -rf $(BUILD)/synth && mkdir -p $(BUILD)/synth/top
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit SYN_UNIT_DIR=$(BUILD)/synth/$$unit SYN_BRIEF=1 || exit 1; done
	$(call guard,synth $(SYN_TOP) top level,$(SYN_TIMEOUT)) $(call synth_run,$<,$(BUILD)/synth/top,,,,$(SYN_UNITS)) \
	  > $(BUILD)/synth/top/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/top/synth.log; echo "FAIL synth $(SYN_TOP) top level"; exit 1; }
	@sed -E 's/^( *htm_[a-z]+) #\(.*\) (u_[a-z_]+ \()$$/\1 \2/' $(BUILD)/synth/top/$(SYN_TOP).v \
	  | cat - $(foreach unit,$(SYN_UNITS),$(BUILD)/synth/$(unit)/$(unit).v) > $(BUILD)/synth/$(SYN_TOP).v
	@$(MAKE) --no-print-directory synth-time

# The timing of the joined netlist alone, again
synth-time:
	$(call guard,timing of $(SYN_TOP),$(SYN_TIMEOUT)) $(call assemble_run,$(SYN_SDC) syn/joined.sdc,$(BUILD)/synth/$(SYN_TOP).v) \
	  > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/synth.log; echo "FAIL timing of $(SYN_TOP)"; exit 1; }
	@python3 scripts/check_synth.py $(BUILD)/synth/synth.log --period $(SYN_PERIOD_PS) --skip '$(SYN_LOG_NOTE)'

# One unit alone, such as UNIT=htm_drain, with the unit budgets of syn/unit.sdc
SYN_UNIT_DIR ?= $(BUILD)/synth-$(UNIT)
synth-unit: $(BUILD)/syn/htm_syn.f
	@test -n "$(UNIT)" || { echo "give UNIT=<module>"; exit 1; }
	@mkdir -p $(SYN_UNIT_DIR)
	$(call guard,synth $(UNIT),$(SYN_TIMEOUT)) $(call synth_run,$<,$(SYN_UNIT_DIR),$(UNIT),syn/unit.sdc,$(SYN_KEEP_$(UNIT))) \
	  > $(SYN_UNIT_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYN_UNIT_DIR)/synth.log; echo "FAIL synth $(UNIT)"; exit 1; }
	@python3 scripts/check_synth.py $(SYN_UNIT_DIR)/synth.log --period $(SYN_PERIOD_PS) --skip '$(SYN_LOG_NOTE)' $(if $(SYN_BRIEF),--brief $(UNIT))

# LAYOUT
# make pnr lays out each unit alone through the stock OpenROAD flow with syn/layout/config.mk and
# syn/layout/unit.sdc, from a synthesis of its own, and proves the routed netlist equal to the RTL.
# A unit is laid out at the default size unless PNR_PARAMS_<unit> names the reduced build. htm_qm is
# about 890,000 cells at the default size, far more than the flow or the proof takes in one run here.
# pnr-top lays out the whole block at the reduced build, for the paths between units. Outside CI.
PNR_PARAMS ?= NUM_PORTS=2 NUM_DESTS=2 NUM_CELLS=32 NUM_BANKS=4
PNR_UNITS ?= htm_adm htm_sched htm_csr htm_ing htm_drain htm_qm htm_buf htm_rd
PNR_PARAMS_htm_qm := $(PNR_PARAMS)
# Without the reset the proof of htm_qm found no relation between the registers in 16 minutes
EQ_RESET_htm_qm := rst_n=0
# The proof of htm_ing found none in 30 minutes without it either
EQ_RESET_htm_ing := rst_n=0
PNR_CORES ?= 3
PNR_TIMEOUT ?= 7200
PNR_UTIL_htm_top ?= 30
PNR_UTIL_htm_rd := 20
# The 192 register-file macros of htm_ing left 2,576 route DRC errors at 35%
PNR_UTIL_htm_ing := 20
.PHONY: pnr pnr-top pnr-synth pnr-layout pnr-unit eq-top eq-unit
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; done; \
	echo "layout and proof of each unit:"; \
	for unit in $(PNR_UNITS); do \
	  printf '  %-10s %-26s %-20s %s\n' $$unit "$$(tail -n 1 $(BUILD)/pnr-$$unit/check.txt 2>/dev/null || echo 'FAIL pnr, no check')" \
	    "$$(cat $(BUILD)/eq-$$unit.status 2>/dev/null || echo 'FAIL equivalence, not run')" \
	    "$$(cat $(BUILD)/synth-$$unit/rtl.txt 2>/dev/null)"; done; \
	exit $$status

# Synthesis with stages for the proof, layout, then the proof. The proof runs after a failed check
# of the layout too, as long as the flow wrote a routed netlist.
pnr-unit:
	@test -n "$(UNIT)" || { echo "give UNIT=<module>"; exit 1; }
	@rm -f $(BUILD)/eq-$(UNIT).status
	@$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) SYN_PARAMS='$(PNR_PARAMS_$(UNIT))' SYN_KEEP_$(UNIT)= \
	  SYN_STAGES=$(abspath $(BUILD)/synth-$(UNIT)/stages)
	@echo "rtl $$(git log -1 --format=%h -- rtl)$$(git status --porcelain -- rtl | grep -q . && echo ' with local changes')" \
	  "$(if $(PNR_PARAMS_$(UNIT)),reduced build,default size)" > $(BUILD)/synth-$(UNIT)/rtl.txt
	@status=0; $(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT) || status=1; \
	if [ -f $(BUILD)/pnr-$(UNIT)/results/asap7/$(UNIT)/base/6_final.v ]; then \
	  $(MAKE) --no-print-directory eq-unit UNIT=$(UNIT) EQ_PARAMS='$(PNR_PARAMS_$(UNIT))' EQ_RESET='$(EQ_RESET_$(UNIT))' || status=1; \
	else echo "FAIL equivalence, no routed netlist" > $(BUILD)/eq-$(UNIT).status; status=1; fi; exit $$status

# The whole block at PNR_PARAMS, for the paths between units. Its proof is eq-top.
pnr-top:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-layout UNIT=htm_top

pnr-synth: SYN_PARAMS = $(PNR_PARAMS)
pnr-synth: SYN_STAGES = $(abspath $(BUILD)/synth-htm_top/stages)
pnr-synth: $(BUILD)/syn/htm_syn.f
	@mkdir -p $(BUILD)/synth-htm_top
	$(call guard,synth htm_top,$(SYN_TIMEOUT)) $(call synth_run,$<,$(BUILD)/synth-htm_top) > $(BUILD)/synth-htm_top/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth-htm_top/synth.log; echo "FAIL synth htm_top"; exit 1; }
	@python3 scripts/check_synth.py $(BUILD)/synth-htm_top/synth.log --period $(SYN_PERIOD_PS) --skip '$(SYN_LOG_NOTE)'

# The flow on the netlist in $(BUILD)/synth-$(UNIT), then the check of its reports
pnr-layout:
	@rm -rf $(BUILD)/pnr-$(UNIT) && mkdir -p $(BUILD)/pnr-$(UNIT)
	$(call guard,layout $(UNIT),$(PNR_TIMEOUT)) env HTM_NETLIST=$(abspath $(BUILD)/synth-$(UNIT)/$(UNIT).v) HTM_UNIT=$(UNIT) \
	  HTM_CORE_UTILIZATION=$(PNR_UTIL_$(UNIT)) HTM_PLACE_DENSITY=$(PNR_DENSITY) \
	  HTM_LAYOUT_DIR=$(abspath syn/layout) \
	  HTM_MACROS="$$(grep -o 'fake[a-z0-9_]*' $(BUILD)/synth-$(UNIT)/$(UNIT).v | sort -u | tr '\n' ' ')" \
	  $(call pnr_run,syn/layout/config.mk,$(BUILD)/pnr-$(UNIT),$(UNIT)) > $(BUILD)/pnr-$(UNIT)/flow.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr-$(UNIT)/flow.log; echo "FAIL pnr $(UNIT)" | tee $(BUILD)/pnr-$(UNIT)/check.txt; exit 1; }
	@python3 scripts/check_pnr.py $(BUILD)/pnr-$(UNIT) --design $(UNIT) | tee $(BUILD)/pnr-$(UNIT)/check.txt

# The routed netlist of htm_top against its RTL at PNR_PARAMS, from the reset state. Without a reset
# the search found no relation between the registers of the whole block. EQ_TOP_FILES can name the
# file list of the RTL that the netlist was laid out from, where rtl/ has moved on since.
EQ_TOP_FILES ?= $(BUILD)/syn/htm_syn.f
eq-top: EQ_BUDGET_S = 2400
eq-top: EQ_RESET = rst_n=0
eq-top: $(EQ_TOP_FILES)
	@{ $(call eq_run,$(EQ_TOP_FILES),htm_top,$(BUILD)/pnr-htm_top/results/asap7/htm_top/base/6_final.v,$(BUILD)/synth-htm_top/stages,$(BUILD)/eq-htm_top,$(PNR_PARAMS)); } \
	  > $(BUILD)/eq-htm_top.log 2>&1 && echo "PASS equivalence htm_top" \
	  || { tail -n 5 $(BUILD)/eq-htm_top.log; echo "FAIL equivalence htm_top"; exit 1; }

# The routed netlist of one unit against its RTL, at the parameters EQ_PARAMS of its build
EQ_PARAMS ?=
eq-unit: $(BUILD)/syn/htm_syn.f
	@rm -f $(BUILD)/eq-$(UNIT).status
	@( $(call eq_run,$(BUILD)/syn/htm_syn.f,$(UNIT),$(BUILD)/pnr-$(UNIT)/results/asap7/$(UNIT)/base/6_final.v,$(BUILD)/synth-$(UNIT)/stages,$(BUILD)/eq-$(UNIT),$(EQ_PARAMS)) ) \
	  > $(BUILD)/eq-$(UNIT).log 2>&1 && echo "PASS equivalence" | tee $(BUILD)/eq-$(UNIT).status \
	  || { tail -n 5 $(BUILD)/eq-$(UNIT).log; echo "FAIL equivalence" | tee $(BUILD)/eq-$(UNIT).status; exit 1; }

clean:
	rm -rf $(BUILD)

# GATE-LEVEL SIMULATION
# One top-level test on the netlist that `make synth` wrote with the same BUILD and SYN_PARAMS,
# with the cell models of the platform and the macro models. The bound checkers are left out
# because they name internal signals. Not part of CI.
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_TIMEOUT ?= 14400
GLS_NETLIST ?= $(BUILD)/synth/$(SYN_TOP).v
GLS_CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_FILES := $(GLS_NETLIST) $(GLS_CELL_MODELS) -f dv/models/models.f -f dv/tb/tb.f
# The cycle watchdog of the test flow, which judges no run without its report
GLS_WATCHDOG := +define+HTM_TB_TOP=tb_htm_top dv/common/htm_tb_watchdog.sv
GLS_MAX_CYCLES ?= 400000
GLS_END := $(BUILD)/test/gls.$(GLS_TEST).end
# Clock period of the testbench
GLS_CLOCK_NS := 2.0834

.PHONY: gls gls-rtl
gls:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/test/run $(BUILD)/cache && rm -f $(GLS_END)
	@$(TESTFLOW) run --name gls.$(GLS_TEST) --timeout $(GLS_TIMEOUT) -- \
	  $(call gls_run,$(GLS_FILES) $(GLS_WATCHDOG),tb_htm_top,$(GLS_SEED),$(addprefix -G,$(SYN_PARAMS)), \
	  +test=$(GLS_TEST) +seed=$(GLS_SEED) +max_cycles=$(GLS_MAX_CYCLES),$(BUILD)/cache/gls,$(GLS_END))
	@end_ns=$$($(call gls_end_ns,$(GLS_END)) 2>/dev/null); [ -z "$$end_ns" ] \
	  || awk -v ns=$$end_ns 'BEGIN {printf "gls.$(GLS_TEST): %d ns simulated, %.0f cycles\n", \
	  ns, ns / $(GLS_CLOCK_NS)}'
	@grep -q '^PASS' $(BUILD)/test/run/gls.$(GLS_TEST).status

# The same test on the RTL at SYN_PARAMS, with the bound checkers, for a build that no test line
# names. Run it before the netlist of such a build is simulated or laid out.
gls-rtl:
	@mkdir -p $(BUILD)/test/run $(BUILD)/cache
	@$(TESTFLOW) run --name rtl.$(GLS_TEST) --timeout $(GLS_TIMEOUT) -- \
	  $(call sim_run,-f rtl/htm.f $(SVA_FILES) -f dv/tb/tb.f $(GLS_WATCHDOG), \
	  tb_htm_top,$(GLS_SEED),$(addprefix -G,$(SYN_PARAMS)),+test=$(GLS_TEST) +seed=$(GLS_SEED) +max_cycles=$(GLS_MAX_CYCLES), \
	  $(BUILD)/cache/rtl$(shell echo ' $(SYN_PARAMS)' | tr -d '=' | tr -s ' ' '_'))
	@grep -q '^PASS' $(BUILD)/test/run/rtl.$(GLS_TEST).status

# COVERAGE
# Line and branch coverage of rtl/ over every test in Verilator, and the test plan's cover points
.PHONY: coverage
coverage:
	@COVERAGE_TIMEOUT=$(COVERAGE_TIMEOUT) python3 scripts/coverage.py

# MUTANTS
# The proofs of the rows that survive, then the deliberate one-line faults of the mutant table,
# each run in its own copy of rtl/, and the counts of the whole table
.PHONY: mutants mutants-report mutant-proofs mutant-eq-one
mutants:
	@status=0; rm -rf $(BUILD)/mutants/proofs; \
	$(MAKE) --no-print-directory mutant-proofs || status=1; \
	$(MAKE) --no-print-directory mutants-report || status=1; \
	exit $$status

# In make ci the proofs run in the first pool of jobs, so this step runs the faults and reports
mutants-report:
	@status=0; \
	python3 scripts/mutants.py run --jobs $(NPROC) --timeout $(TEST_TIMEOUT) --no-verdict || status=1; \
	python3 scripts/mutants.py report || status=1; \
	exit $$status

# Proofs of surviving rows, one file per row in formal/mutants/. A .sby file is a miter of the unit
# and its faulted copy, whose tasks must each end as they expect. A .eq file has the equivalence
# checker compare the synthesized faulted copy with the RTL, and a control fault that must differ.
# The miters take longest, so they start first.
MUTANT_PROOFS ?= $(sort $(basename $(notdir $(wildcard formal/mutants/*.sby)))) \
  $(sort $(basename $(notdir $(wildcard formal/mutants/*.eq))))
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_JOBS ?= 3
MUTANT_PROOF_STATUS = $(addprefix $(BUILD)/mutants/proofs/,$(addsuffix .status,$(MUTANT_PROOFS)))

mutant-proofs:
	@mkdir -p $(BUILD)/mutants/proofs; rm -f $(MUTANT_PROOF_STATUS)
	@$(MAKE) --no-print-directory -j$(MUTANT_PROOF_JOBS) $(MUTANT_PROOF_STATUS)
	@status=0; for proof in $(MUTANT_PROOFS); do \
	  grep -q '^PASS' $(BUILD)/mutants/proofs/$$proof.status || status=1; done; exit $$status

# A proof that fails still writes its status, so that the others run on
$(BUILD)/mutants/proofs/%.status:
	@start=$$(date +%s); \
	if [ -f formal/mutants/$*.eq ]; then \
	  $(call timed,mutant-proofs,$*) python3 scripts/mutants.py prove $* --timeout $(MUTANT_PROOF_TIMEOUT) \
	    > $(BUILD)/mutants/proofs/$*.log 2>&1; \
	else \
	  $(call timed,mutant-proofs,$*) $(LIMIT) $(MUTANT_PROOF_TIMEOUT) sby -f -j 1 --prefix $(BUILD)/mutants/proofs/$* \
	    formal/mutants/$*.sby > $(BUILD)/mutants/proofs/$*.log 2>&1; \
	fi; \
	if [ $$? -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	elapsed=$$(( $$(date +%s) - start )); \
	printf '%s\t%s\n' $$verdict $$elapsed > $@; \
	echo "$$verdict mutant proof $* ($$elapsed s, $(BUILD)/mutants/proofs/$*.log)"

# One faulted copy synthesized and compared with the RTL, called by scripts/mutants.py prove. The
# file lists and the folder come from the script. The exit status of the checker goes to DIR/eq.rc.
mutant-eq-one: EQ_MEM_GB = 4
mutant-eq-one: EQ_THREADS = 1
mutant-eq-one: EQ_BUDGET_S = 600
mutant-eq-one:
	@rm -rf $(DIR)/synth && mkdir -p $(DIR)/synth
	@$(call guard,synth $(ID),$(MUTANT_PROOF_TIMEOUT)) $(call synth_run,$(MUTANT_F),$(DIR)/synth,$(TOP),syn/unit.sdc) \
	  > $(DIR)/synth.log 2>&1 || { tail -n 20 $(DIR)/synth.log; echo "synthesis of $(ID) failed"; exit 1; }
	@( $(call eq_run,$(ORIGINAL_F),$(TOP),$(DIR)/synth/$(TOP).v,$(DIR)/synth/stages,$(DIR)/eq,$(SYN_PARAMS)) ) \
	  > $(DIR)/eq.log 2>&1; echo $$? > $(DIR)/eq.rc

# FORMAL
# Bounded proofs at the small build, one per file in formal/. An undecided run fails.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_OK := $(addprefix $(BUILD)/formal/,$(addsuffix .ok,$(FORMAL_PROOFS)))

.PHONY: formal formal-prepare formal-report
formal: formal-prepare
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(FORMAL_OK) > $(BUILD)/formal/jobs.log 2>&1 || true
	@$(MAKE) --no-print-directory formal-report

formal-prepare:
	@mkdir -p $(BUILD)/formal && rm -f $(FORMAL_OK)

formal-report:
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(BUILD)/formal/$$proof.ok ]; then echo "PASS formal $$proof"; \
	  else echo "FAIL formal $$proof ($(BUILD)/formal/$$proof.log)"; status=1; fi; \
	done; \
	exit $$status

$(BUILD)/formal/%.ok: formal/%.sby
	$(call timed,formal,$*) $(LIMIT) $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log
	@touch $@

# Deeper runs of the proofs in formal/deep, one at a time. Outside CI.
FORMAL_DEEP_TIMEOUT ?= 7200
.PHONY: formal-deep
formal-deep:
	@mkdir -p $(BUILD)/formal-deep
	@status=0; \
	for sby in $(wildcard formal/deep/*.sby); do \
	  proof=$$(basename $$sby .sby); \
	  $(LIMIT) $(FORMAL_DEEP_TIMEOUT) sby -f -d $(BUILD)/formal-deep/$$proof $$sby > $(BUILD)/formal-deep/$$proof.log 2>&1; \
	  if grep -q "DONE (PASS" $(BUILD)/formal-deep/$$proof.log; then echo "PASS formal-deep $$proof"; \
	  else echo "FAIL formal-deep $$proof ($(BUILD)/formal-deep/$$proof.log)"; status=1; fi; \
	done; \
	exit $$status

# STRESS
# Long seeds of the random stress test in the simulator, outside CI. Each line of STRESS_LIST is a
# run name and its plusargs at the default build, and runs as stress.<name>.sim.
STRESS_LIST ?= dv/tb/stress_seeds.txt
STRESS_JOBS ?= 2
STRESS_TIMEOUT ?= 3600
STRESS_FILES = -f rtl/htm.f $(SVA_FILES) -f dv/tb/tb.f +define+HTM_TB_TOP=tb_htm_top dv/common/htm_tb_watchdog.sv
STRESS_RUNS = $(shell sed -e 's/\#.*//' $(STRESS_LIST) | awk 'NF {print $$1}')
STRESS_STATUS = $(foreach r,$(STRESS_RUNS),$(BUILD)/test/run/stress.$(r).sim.status)
stress_args = $(shell sed -e 's/\#.*//' $(STRESS_LIST) | awk '$$1 == "$(1)" {$$1 = ""; print}')

.PHONY: stress
stress:
	@mkdir -p $(BUILD)/test/run && rm -f $(STRESS_STATUS)
	@$(MAKE) --no-print-directory -k -j$(STRESS_JOBS) $(STRESS_STATUS) || true
	@failed=0; for run in $(STRESS_RUNS); do \
	  grep -q '^PASS' $(BUILD)/test/run/stress.$$run.sim.status 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	echo "stress: $(words $(STRESS_RUNS)) runs, $$failed failed"; \
	test $$failed = 0

$(BUILD)/test/run/stress.%.sim.status:
	@$(TESTFLOW) run --name stress.$*.sim --timeout $(STRESS_TIMEOUT) -- \
	  $(call sim_run,$(STRESS_FILES),tb_htm_top,$(patsubst +seed=%,%,$(filter +seed=%,$(call stress_args,$*))),,$(call stress_args,$*),$(BUILD)/test/cache/top)
