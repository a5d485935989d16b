# ak_pdc synthesis on ASAP7

AK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM         = asap7
export DESIGN_NAME     ?= ak_pdc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources of the unit's file list and the lists it reads
AK_FILE_LIST := rtl/$(DESIGN_NAME).f
AK_LISTS     := $(shell cd $(AK_ROOT) && sed -n 's|^-f ||p' $(AK_FILE_LIST)) $(AK_FILE_LIST)
AK_SOURCES   := $(shell cd $(AK_ROOT) && grep -h '\.v$$' $(AK_LISTS))
AK_INCDIRS   := $(sort $(shell cd $(AK_ROOT) && sed -n 's|^+incdir+||p' $(AK_LISTS)))

export VERILOG_FILES        := $(addprefix $(AK_ROOT)/,$(AK_SOURCES))
export VERILOG_INCLUDE_DIRS := $(addprefix $(AK_ROOT)/,$(AK_INCDIRS))
export VERILOG_DEFINES      = -DAK_ASAP7
export SDC_FILE             = $(AK_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Keep units of more than 1,000 NAND2 equivalents as hierarchy, so that
# cells and paths can be counted per unit
export SYNTH_HIERARCHICAL = 1

# Macros used by ak_ram_sp_fakeram and ak_ram_tp_regfile
AK_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(AK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement for make pnr, set per unit in syn/pnr.sh
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# Repair hold to 70 ps above zero. The repair after clock-tree synthesis of
# ak_xlt found no hold violation, yet after routing its macro write-data paths
# failed hold at the fast corner by 62.8 ps.
export HOLD_SLACK_MARGIN ?= 70
