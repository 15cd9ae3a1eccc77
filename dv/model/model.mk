# Protocol models: generate each checker, compile it and run it to completion.

MODEL_DIR := dv/model
MODEL_BUILD ?= $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16

# Every state of the pipeline has an idle cycle, so it proves drain by its liveness
# property. The fence model reaches a quiet phase in which a stuck state is a deadlock.
MODEL_DEADLOCK_htm_qm_pipe := off
MODEL_DEADLOCK_htm_fence := stuck

MODELS := htm_fence htm_qm_pipe

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	@command -v rumur > /dev/null || { echo "model $*: rumur is not installed"; exit 1; }
	rumur --threads $(MODEL_THREADS) --deadlock-detection $(MODEL_DEADLOCK_$*) \
	  --output $(MODEL_BUILD)/$*.c $<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	timeout --kill-after=10 $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; \
	status=$$?; \
	echo "model $*: exit $$status after $$(( $$(date +%s) - start )) s, log $(MODEL_BUILD)/$*.log"; \
	grep -E "^[[:space:]]+[0-9]+ states," $(MODEL_BUILD)/$*.log || true; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo "model $*: FAIL, ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -E -A2 "error trace for the error" $(MODEL_BUILD)/$*.log | tail -n 1; \
	  echo "model $*: FAIL"; exit 1; fi; \
	echo "model $*: pass"
