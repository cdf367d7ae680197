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

# JSN_UNIT names one unit under jsn_top for make pnr, laid out on its own
JSN_UNIT ?=

ifneq ($(JSN_UNIT),)
  export DESIGN_NAME     = $(JSN_UNIT)
  export DESIGN_NICKNAME = $(JSN_UNIT)_$(JSN_SIZE)
else ifeq ($(JSN_SIZE),small)
  export DESIGN_NAME     = jsn_synth_small
  export DESIGN_NICKNAME = jsn_synth_small
else
  export DESIGN_NAME     = jsn_top
  export DESIGN_NICKNAME = jsn_top
endif

ifneq ($(JSN_UNIT),)
  ifeq ($(JSN_SIZE),small)
    export VERILOG_TOP_PARAMS = Cfg jsn_pkg::JsnCfgSmall
  endif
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
ifeq ($(JSN_SIZE)$(JSN_UNIT),small)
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

# A unit on its own is flattened, because its layout is reported whole
ifneq ($(JSN_UNIT),)
  export SYNTH_HIERARCHICAL    = 0
  export OPENROAD_HIERARCHICAL = 0
endif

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

# Floorplan of each unit at the size that make pnr lays it out: die width
# and height, then the macro halo across and along the rows, all in um. The
# SRAM pins sit on one long edge in Metal2, and routing cannot cross a macro
# on Metal2 to Metal4, so the halo along the rows leaves channels wide enough
# for the pins of the two macros that face each other. Vertical routes can
# only pass beside the macros, so the dies of jsn_report_fifo and jsn_stats
# leave a band of 600 to 700 um beside or between two columns of macros.
# The halo is not used where a macro grid below places the macros. The units
# from jsn_regs down are sized from their synthesis area and have not been
# laid out yet. The port guard's die is set by its 4,067 pins, which need
# a perimeter of about 3,900 um.
#                          width height halo_x halo_y
jsn_floorplan.jsn_template_ram  = 1900   1800     20    100
jsn_floorplan.jsn_timebase      =  200    200     20     20
jsn_floorplan.jsn_count_merge   =  160    160     20     20
jsn_floorplan.jsn_report_fifo   = 2200   2000     20     60
jsn_floorplan.jsn_stats         = 2300   2100     20     60
jsn_floorplan.jsn_regs          = 1300   1300     20     60
jsn_floorplan.jsn_pathrate      =  840    840     20     20
jsn_floorplan.jsn_report_rx     = 1800   1800     20     60
jsn_floorplan.jsn_framer        = 3400   3400     20     60
jsn_floorplan.jsn_port_guard    = 1000   1000     20     20
jsn_floorplan.jsn_ingest        = 2000   2200     20     60
jsn_floorplan.jsn_bufmgr        = 2600   2600     20     60
jsn_floorplan.jsn_dram_rd       = 4000   4000     20     60
jsn_floorplan.jsn_pacer         = 1500   1500     20     60
jsn_floorplan.jsn_retx          = 2600   2600     20     60

# Units whose macros are placed by syn/place_macros.tcl instead of the
# macro placer: x of the left and right columns, y of the lowest row and
# row pitch in um, then the number of macros in the left column. The
# macro placer flipped some template RAM macros so that two rows of pins
# faced each other in one channel, and detailed routing then held at a few
# violations where that channel met the band between the columns. The
# report FIFO's six rows leave 162 um under each row of pins and 168 um
# above the top row for the routes to the ports. With 1700 um, a channel of
# 184 um and a top margin of 32 um, global routing overflowed above the
# top right macro.
#                          left_x right_x bottom  pitch left
jsn_macro_grid.jsn_template_ram = 40.26 1075.56 122.68 359.10 5
jsn_macro_grid.jsn_report_fifo  = 40.26 1457.16 182.32 298.62 6

ifneq ($(JSN_UNIT),)
  jsn_floorplan := $(or $(jsn_floorplan.$(JSN_UNIT)),$(error config.mk: no floorplan for $(JSN_UNIT)))
  jsn_die_width  := $(word 1,$(jsn_floorplan))
  jsn_die_height := $(word 2,$(jsn_floorplan))
  export DIE_AREA  = 0 0 $(jsn_die_width) $(jsn_die_height)
  export CORE_AREA = 20 20 $(shell echo $$(($(jsn_die_width) - 20))) $(shell echo $$(($(jsn_die_height) - 20)))
  export MACRO_PLACE_HALO      = $(word 3,$(jsn_floorplan)) $(word 4,$(jsn_floorplan))
  export PDN_TCL               = $(SYN_DIR)/pdn.tcl
  export PRE_CTS_TCL           = $(SYN_DIR)/pnr_repair.tcl
  export PRE_GLOBAL_ROUTE_TCL  = $(SYN_DIR)/pnr_repair.tcl
  export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_report.tcl
  ifneq ($(jsn_macro_grid.$(JSN_UNIT)),)
    export JSN_MACRO_GRID      = $(jsn_macro_grid.$(JSN_UNIT))
    export MACRO_PLACEMENT_TCL = $(SYN_DIR)/place_macros.tcl
  endif
endif

# The incremental global route after the repair of the routed template RAM
# and of the ingest stops with GRT-0183 (heap underflow in the 3D maze
# route), so those units skip the repair there. Their timing is repaired
# after the clock tree and checked on the routed unit as for every other
# unit.
ifneq ($(filter jsn_template_ram jsn_ingest,$(JSN_UNIT)),)
  export SKIP_INCREMENTAL_REPAIR = 1
endif

# The platform grid does not join VDD!, VDDARRAY! and VSS! of the SRAM
# macros, so a unit layout takes its grid from syn/pdn.tcl. Synthesis and
# timing of the whole design do not read it.
