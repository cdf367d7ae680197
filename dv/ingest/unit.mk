# ==========================================================================
# unit.mk : ingest segmenter unit test
# ==========================================================================

UNIT_TESTS += test-ingest

.PHONY: test-ingest

INGEST_DIR   := $(BUILD)/ingest
INGEST_BIN   := $(INGEST_DIR)/obj/Vtb_ingest
INGEST_SEEDS ?= 1 2 3
INGEST_SRC   := dv/ingest/ingest.vlt \
                rtl/core/jsn_pkg.sv \
                $(shell cat rtl/common/common.f) \
                $(shell cat rtl/core/ingest.f) \
                dv/ingest/tb_ingest_pkg.sv \
                dv/ingest/tb_ingest.sv

# The second build stages 128 beats, the depth that fills the RAM macros
INGEST_DEEP_BIN   := $(INGEST_DIR)/obj_stage128/Vtb_ingest
INGEST_DEEP_SEEDS ?= 4

define ingest_build
	@mkdir -p $(INGEST_DIR)
	@echo "verilator tb_ingest $(2), log in $(INGEST_DIR)/build$(2).log"
	@$(VERILATOR) --binary --timing -Wall --assert -j 2 $(VERILATOR_COVERAGE) --top-module tb_ingest $(3) \
	  -Mdir $(1) dv/ingest/ingest.vlt rtl/core/jsn_pkg.sv \
	  -f rtl/common/common.f -f rtl/core/ingest.f \
	  dv/ingest/tb_ingest_pkg.sv dv/ingest/tb_ingest.sv > $(INGEST_DIR)/build$(2).log 2>&1 || \
	  { tail -n 30 $(INGEST_DIR)/build$(2).log; echo "FAIL tb_ingest$(2): build error"; exit 1; }
endef

$(INGEST_BIN): $(COVERAGE_STAMP) $(INGEST_SRC) rtl/common/common.f rtl/core/ingest.f
	$(call ingest_build,$(INGEST_DIR)/obj,,)

$(INGEST_DEEP_BIN): $(COVERAGE_STAMP) $(INGEST_SRC) rtl/common/common.f rtl/core/ingest.f
	$(call ingest_build,$(INGEST_DIR)/obj_stage128,_stage128,+define+TB_STAGE_BEATS=128)

# Each seed passes only with its PASS line and no assertion or error message
CASES_test-ingest := $(addprefix seed,$(INGEST_SEEDS)) $(addprefix stage128-seed,$(INGEST_DEEP_SEEDS))
INGEST_PICK       := $(patsubst seed%,%,$(call pick_cases,$(addprefix seed,$(INGEST_SEEDS))))
INGEST_DEEP_PICK  := $(patsubst stage128-seed%,%,$(call pick_cases,$(addprefix stage128-seed,$(INGEST_DEEP_SEEDS))))

test-ingest: $(if $(INGEST_PICK),$(INGEST_BIN)) $(if $(INGEST_DEEP_PICK),$(INGEST_DEEP_BIN))
	$(call check_case,test-ingest)
	@status=0; \
	for run in $(foreach seed,$(INGEST_PICK),obj:$(seed)) \
	           $(foreach seed,$(INGEST_DEEP_PICK),obj_stage128:$(seed)); do \
	  build=$${run%%:*}; seed=$${run##*:}; \
	  log=$(INGEST_DIR)/$$build.seed$$seed.log; \
	  $(INGEST_DIR)/$$build/Vtb_ingest +SEED=$$seed $(call coverage_file,ingest-$$build-seed$$seed) \
	    > $$log 2>&1; code=$$?; \
	  grep -E '^(phase|throughput|cover|gate|ERROR)' $$log | sed "s/^/[$$build seed $$seed] /"; \
	  if [ $$code -ne 0 ] || ! grep -q '^PASS tb_ingest$$' $$log || \
	     grep -q -E '%Error|Assertion failed|^ERROR' $$log; then \
	    grep -E '%Error|FAIL' $$log | head -n 5 | sed "s/^/[$$build seed $$seed] /"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS tb_ingest"; else echo "FAIL tb_ingest"; fi; \
	exit $$status

# Standard-cell area of the unit with the SRAM macros as black boxes. The
# macro areas are those of the SRAM Liberty files and are not added here.
.PHONY: area-ingest

INGEST_STDCELL_LIB ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

area-ingest:
	@mkdir -p $(INGEST_DIR)
	@test -f "$(INGEST_STDCELL_LIB)" || { echo "FAIL area-ingest: no $(INGEST_STDCELL_LIB)"; exit 1; }
	@TMPDIR=/tmp JSN_STDCELL_LIB=$(INGEST_STDCELL_LIB) JSN_AREA_REPORT=$(INGEST_DIR)/area.rpt \
	  $(YOSYS) -q -l $(INGEST_DIR)/area.log -c dv/ingest/area.tcl > /dev/null || \
	  { echo "FAIL area-ingest: see $(INGEST_DIR)/area.log"; exit 1; }
	@grep -E 'Chip area|_bm_bist' $(INGEST_DIR)/area.rpt
