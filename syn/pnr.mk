# ==========================================================================
# pnr.mk : layout of the units under jsn_top with the OpenROAD flow
# ==========================================================================

BUILD      ?= build
PYTHON     ?= python3
PNR_CORES  ?= $(shell nproc)
PNR_WORK   := $(abspath $(BUILD)/pnr)
PNR_CONFIG := $(abspath syn/config.mk)

# --------------------------------------------------------------------------
# Units
# --------------------------------------------------------------------------

# Every module at the first instance level under jsn_top, with the size of
# its layout. A unit past 40,000 cells at full size is laid out with
# JsnCfgSmall. The framers and report receivers are laid out once, as port
# 0, because PortIndex only changes constants. The clock gates are single
# library cells and are not laid out on their own.
#   unit                 size
PNR_TABLE := \
  jsn_template_ram:full \
  jsn_timebase:full \
  jsn_count_merge:full \
  jsn_report_fifo:full \
  jsn_stats:full \
  jsn_regs:small \
  jsn_pathrate:small \
  jsn_report_rx:full \
  jsn_framer:small \
  jsn_port_guard:full \
  jsn_ingest:full \
  jsn_bufmgr:small \
  jsn_dram_rd:small \
  jsn_pacer:small \
  jsn_retx:full

UNITS ?= $(foreach entry,$(PNR_TABLE),$(firstword $(subst :, ,$(entry))))

pnr_size = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(PNR_TABLE))),$(error pnr.mk: $(1) is not in PNR_TABLE))

PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(PNR_WORK)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_WORK)/$(1) JSN_UNIT=$(1) \
  JSN_SIZE=$(call pnr_size,$(1)) NUM_CORES=$(PNR_CORES)

# --------------------------------------------------------------------------
# Targets
# --------------------------------------------------------------------------

.PHONY: pnr

# Each unit runs to the final report, one after the other, and a failed
# flow leaves its unit without reports, which the reader then reports.
pnr:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FAIL pnr: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@failed=""; \
	$(foreach unit,$(UNITS),mkdir -p $(PNR_WORK)/$(unit); \
	echo "pnr: $(unit) at $(call pnr_size,$(unit)) size in $(PNR_WORK)/$(unit)"; \
	$(call PNR_FLOW,$(unit)) finish > $(PNR_WORK)/$(unit)/flow.log 2>&1 || \
	  { echo "FAIL pnr: flow of $(unit), see $(PNR_WORK)/$(unit)/flow.log"; failed="$$failed $(unit)"; }; ) \
	set -o pipefail; \
	$(PYTHON) syn/report.py --pnr $(foreach unit,$(UNITS),$(unit):$(call pnr_size,$(unit)):$(PNR_WORK)/$(unit)) \
	  | tee $(PNR_WORK)/units.txt || exit 1; \
	test -z "$$failed" || { echo "FAIL pnr: flow failed for$$failed"; exit 1; }
