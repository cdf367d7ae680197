# ==========================================================================
# model.mk : Rumur protocol models
# ==========================================================================

MODEL_GOAL    := $(.DEFAULT_GOAL)
BUILD         ?= build
MODEL_DIR     := model
MODEL_BUILD   := $(BUILD)/model
MODEL_NAMES   := jsn_bufmgr_pipe jsn_protocol jsn_retx_pipe
MODEL_BINS    := $(addprefix $(MODEL_BUILD)/,$(MODEL_NAMES))
MODEL_RUNS    := $(addprefix model-,$(MODEL_NAMES))
MODEL_THREADS ?= 2
MODEL_LIMIT   := 300

.PHONY: model $(MODEL_RUNS)

model: $(MODEL_RUNS)

# --------------------------------------------------------------------------
# Verifier build
# --------------------------------------------------------------------------

$(MODEL_BINS): $(MODEL_BUILD)/%: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	rumur --threads $(MODEL_THREADS) $< -o $@.c
	cc -O2 -mcx16 -o $@ $@.c -lpthread

# --------------------------------------------------------------------------
# Run
# --------------------------------------------------------------------------

# A run passes only if the verifier exits cleanly within the limit, says
# that it found no error and prints its completion line.
$(MODEL_RUNS): model-%: $(MODEL_BUILD)/%
	@log=$(MODEL_BUILD)/$*.log; \
	start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $< > $$log 2>&1; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.$$' $$log); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL $*: no result within $(MODEL_LIMIT) s, see $$log"; \
	  exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found\.' $$log || [ -z "$$summary" ]; then \
	  echo "FAIL $*: exit status $$status, see $$log"; \
	  exit 1; \
	fi; \
	echo "PASS $*:$$summary (wall $$seconds s)"

.DEFAULT_GOAL := $(MODEL_GOAL)
