# Lint, test, elaboration and synthesis of Hartland-TM. Tool command lines are in tools/tools.mk.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
NPROC := $(shell nproc)
BUILD ?= build
export BUILD

include syn/asap7.mk
include tools/tools.mk

TESTFLOW := python3 scripts/testflow.py
FLATTEN := python3 scripts/flatten_f.py
TEST_TIMEOUT ?= 900

.PHONY: all ci check-tools lint lint-prepare lint-report test test-prepare test-report test-one elab synth synth-unit clean
all: ci

OPEN_TOOLS := verilator slang verible-verilog-format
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
# Lint jobs and test runs share one pool of jobs, the long ones first. Every step runs,
# and the target fails if any of them did.
ci: check-tools
	@$(MAKE) --no-print-directory lint-prepare test-prepare
	@$(MAKE) --no-print-directory -k -j$(NPROC) -f Makefile -f $(BUILD)/test/runs.mk \
	  $(LINT_OK) test-runs > $(BUILD)/ci-jobs.log 2>&1 || true
	@status=0; \
	for step in lint-report test-report elab formal mutants; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; \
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

$(BUILD)/lint/vl-%.ok:
	verilator --lint-only -Wall $(LINT_VLT) -f rtl/htm.f --top-module htm_top \
	  $(addprefix -G,$(LINT_PARAMS_$*)) > $(BUILD)/lint/vl-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-%.ok:
	slang -Werror -f rtl/htm.f --top htm_top $(addprefix -G ,$(LINT_PARAMS_$*)) \
	  > $(BUILD)/lint/slang-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-sva-%.ok:
	slang -Werror -f rtl/htm.f $(SVA_FILES) --top htm_top $(addprefix -G ,$(LINT_PARAMS_$*)) \
	  > $(BUILD)/lint/slang-sva-$*.log 2>&1
	@touch $@

$(BUILD)/lint/slang-tb.ok:
	slang -Werror --timescale 1ns/1ps -f rtl/htm.f $(SVA_FILES) -f dv/tb/tb.f --top tb_htm_top \
	  > $(BUILD)/lint/slang-tb.log 2>&1
	@touch $@

$(BUILD)/lint/slang-unit-%.ok:
	slang -Werror --timescale 1ns/1ps +incdir+rtl/include $$($(TESTFLOW) unit-bench $*) \
	  > $(BUILD)/lint/slang-unit-$*.log 2>&1
	@touch $@

# The synthesis view: macro-mapped RAM wrappers and the macro models
$(BUILD)/lint/vl-synth-view.ok: $(BUILD)/syn/htm_syn.f
	verilator --lint-only -Wall $(LINT_VLT) -f $< dv/models/*.v --top-module htm_top \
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
	@$(MAKE) --no-print-directory -k -j$(NPROC) -f Makefile -f $(BUILD)/test/runs.mk test-runs || true
	@$(MAKE) --no-print-directory test-report

test-prepare:
	@rm -rf $(BUILD)/test/run && mkdir -p $(BUILD)/test/run
	@$(TESTFLOW) rules $(BUILD)/test/runs.mk

test-report:
	@$(TESTFLOW) summary

# One run by name, such as RUN=top.smoke.sim
test-one:
	@test -n "$(RUN)" || { echo "give RUN=<run name>"; exit 1; }
	@mkdir -p $(BUILD)/test/run && rm -f $(BUILD)/test/run/$(RUN).status
	@$(TESTFLOW) rules $(BUILD)/test/runs.mk
	@$(MAKE) --no-print-directory -f Makefile -f $(BUILD)/test/runs.mk $(BUILD)/test/run/$(RUN).status
	@grep -q '^PASS' $(BUILD)/test/run/$(RUN).status

# $(call vl_build,FILES,TOP,PARAMS,DIR): one model for random initial state
# The C++ is compiled without optimization: the big models build in a minute or two instead of
# most of an hour, and the tests are short.
VL_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
vl_build = verilator --binary --timing --assert --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps +incdir+rtl/include $(LINT_VLT) $(1) --top-module $(2) $(3) \
  --Mdir $(4) -j 4 -MAKEFLAGS "$(VL_CXX_OPT)"
# $(call vl_run,MODEL,SEED,PLUSARGS)
vl_run = $(1) +verilator+rand+reset+2 +verilator+seed+$(2) $(3)

# ELABORATION
elab: $(BUILD)/syn/htm_syn.f
	@mkdir -p $(BUILD)/elab
	@$(call elab_run,$<) > $(BUILD)/elab/elab.log 2>&1 \
	  && echo "PASS elab ($(BUILD)/elab/elab.log)" \
	  || { cat $(BUILD)/elab/elab.log; echo "FAIL elab ($(BUILD)/elab/elab.log)"; exit 1; }

# SYNTHESIS
synth: $(BUILD)/syn/htm_syn.f
	@for lib in $(SYN_LIBS) $(SYN_MACRO_LIBS); do \
	  [ -f $$lib ] || { echo "missing library $$lib"; exit 1; }; done
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$<,$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/synth.log; echo "FAIL synth"; exit 1; }
	@python3 scripts/check_synth.py $(BUILD)/synth/synth.log --period $(SYN_PERIOD_PS)

# One unit alone at the default size, such as UNIT=htm_drain, with the unit budgets of syn/unit.sdc
synth-unit: $(BUILD)/syn/htm_syn.f
	@test -n "$(UNIT)" || { echo "give UNIT=<module>"; exit 1; }
	@mkdir -p $(BUILD)/synth-$(UNIT)
	$(call synth_run,$<,$(BUILD)/synth-$(UNIT),$(UNIT),syn/unit.sdc) > $(BUILD)/synth-$(UNIT)/synth.log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth-$(UNIT)/synth.log; echo "FAIL synth $(UNIT)"; exit 1; }
	@python3 scripts/check_synth.py $(BUILD)/synth-$(UNIT)/synth.log --period $(SYN_PERIOD_PS)

clean:
	rm -rf $(BUILD)

# COVERAGE
# Line and branch coverage of rtl/ over every test in Verilator, and the test plan's cover points
.PHONY: coverage
coverage:
	@python3 scripts/coverage.py --jobs $(NPROC)

# MUTANTS
# Deliberate one-line faults of the mutant table, each run in its own copy of rtl/
.PHONY: mutants
mutants:
	@python3 scripts/mutants.py run --jobs $(NPROC)

# FORMAL
# Bounded proofs at the small build, one per file in formal/. An undecided run fails.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_OK := $(addprefix $(BUILD)/formal/,$(addsuffix .ok,$(FORMAL_PROOFS)))

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal && rm -f $(FORMAL_OK)
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(FORMAL_OK) > $(BUILD)/formal/jobs.log 2>&1 || true
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(BUILD)/formal/$$proof.ok ]; then echo "PASS formal $$proof"; \
	  else echo "FAIL formal $$proof ($(BUILD)/formal/$$proof.log)"; status=1; fi; \
	done; \
	exit $$status

$(BUILD)/formal/%.ok: formal/%.sby
	sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1
	@grep -q "DONE (PASS" $(BUILD)/formal/$*.log
	@touch $@
