# ==========================================================================
# formal.mk : SymbiYosys proofs of the unit properties
# ==========================================================================

.PHONY: formal

FORMAL_DIR   := $(BUILD)/formal
FORMAL_JOBS  ?= $(shell nproc)
# The read engine's bounded check takes about 300 s alone and ran past 900 s
# on a loaded machine, so each task gets 1,800 s
FORMAL_LIMIT ?= 1800

# Every task prints its own verdict. An error, a time-out or an undecided
# proof fails the target like a failed one, and so does a proof held out
# by a "# held out:" line in its sby file unless FORMAL_RUN_HELD is set.
formal:
	@mkdir -p $(FORMAL_DIR)
	@$(PYTHON) dv/formal/run_formal.py --build $(FORMAL_DIR) --jobs $(FORMAL_JOBS) \
	  --limit $(FORMAL_LIMIT) $(if $(FORMAL_RUN_HELD),--run-held) $(FORMAL_PROOFS) 2>&1 | \
	  tee $(FORMAL_DIR)/formal.log; \
	  exit $${PIPESTATUS[0]}
