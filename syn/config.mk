# ==========================================================================
# config.mk : OpenROAD flow configuration for IHP SG13G2
# ==========================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# --------------------------------------------------------------------------
# Design
# --------------------------------------------------------------------------

# JSN_SIZE=small selects the reduced configuration through its wrapper
JSN_SIZE ?= full

export PLATFORM = ihp-sg13g2

ifeq ($(JSN_SIZE),small)
  export DESIGN_NAME     = jsn_synth_small
  export DESIGN_NICKNAME = jsn_synth_small
else
  export DESIGN_NAME     = jsn_top
  export DESIGN_NICKNAME = jsn_top
endif

# Source list, expanded from the nested file lists of rtl/core/jsn_top.f
jsn_empty :=
jsn_space := $(jsn_empty) $(jsn_empty)
jsn_check  = $(if $(wildcard $(REPO_DIR)/$(1)),$(1),$(error config.mk: $(1) does not exist))
jsn_read_list = $(foreach entry,$(subst -f$(jsn_space),-f:,$(file <$(REPO_DIR)/$(call jsn_check,$(1)))),$\
  $(if $(filter -f:%,$(entry)),$(call jsn_read_list,$(patsubst -f:%,%,$(entry))),$(REPO_DIR)/$(call jsn_check,$(entry))))

JSN_FILE_LIST := $(call jsn_read_list,rtl/core/jsn_top.f)

# The flow expands every variable without arguments, so the helpers go
undefine jsn_read_list
undefine jsn_check

export VERILOG_FILES = $(JSN_FILE_LIST)
ifeq ($(JSN_SIZE),small)
  export VERILOG_FILES += $(SYN_DIR)/jsn_synth_small.sv
endif

export VERILOG_DEFINES    = -D JSN_SRAM_MACROS
export SDC_FILE           = $(SYN_DIR)/constraints.sdc

# --------------------------------------------------------------------------
# Synthesis
# --------------------------------------------------------------------------

# The slang frontend reads the SystemVerilog of the package and the structs.
# Yosys's own ABC pass inside synth is skipped because it turns adders into
# ripple chains, and the flow maps with ABC afterwards.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Every module keeps its hierarchy, so cells, area and slack can be
# reported per unit, and OpenROAD reads the netlist hierarchically.
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1

# --------------------------------------------------------------------------
# SRAM macros
# --------------------------------------------------------------------------

# Every shape that the RAM wrappers can pick (those with a bit mask)
SRAM_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(basename $(notdir $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*_bm_bist.lef))))

ifeq ($(SRAM_MACROS),)
  $(error config.mk: no SRAM macro LEF found in $(SRAM_DIR)/lef)
endif

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# The slang frontend blackboxes the cells of ADDITIONAL_LIBS, so the macro
# instances in the RAM wrappers bind to their Liberty views
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# --------------------------------------------------------------------------
# Corners and timing repair
# --------------------------------------------------------------------------

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# --------------------------------------------------------------------------
# Floorplan
# --------------------------------------------------------------------------

# Sized from make synth: the macros with their 40 um halo (21.4 mm2 full,
# 18.5 mm2 reduced), the standard cells at 60 % density (10.6 and 6.6 mm2),
# and a fifth more for macro packing. The core sits 20 um inside the die,
# as the power ring needs.
ifeq ($(JSN_SIZE),small)
  export DIE_AREA  = 0 0 5500 5500
  export CORE_AREA = 20 20 5480 5480
else
  export DIE_AREA  = 0 0 6200 6200
  export CORE_AREA = 20 20 6180 6180
endif

export PLACE_DENSITY = 0.60

# The platform grid stops at TopMetal1 and TopMetal2 over the standard cell
# rows. A layout also needs a macro grid that joins VDD!, VDDARRAY! and VSS!
# of every macro from Metal4 with Metal5 stripes, connected up to TopMetal1,
# with VDD! and VDDARRAY! tied to VDD. Set PDN_TCL to such a grid before
# make pnr, because synthesis and timing do not read it.
