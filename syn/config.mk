CHV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CHV_BUILD ?= small

include $(CHV_ROOT)/syn/sram_macros.mk

export DESIGN_NAME = chv_top
export DESIGN_NICKNAME = chv_$(CHV_BUILD)
export PLATFORM = ihp-sg13g2

# sources and include folders of a file list and of the lists it names, paths from the repository root
chv_words = $(if $(1),$(foreach word,$(shell cat $(CHV_ROOT)/$(1)),$(if $(filter %.f,$(word)),$(call chv_words,$(word)),$(word))))
CHV_WORDS := $(call chv_words,rtl/chv_$(CHV_BUILD).f)

export VERILOG_FILES = $(addprefix $(CHV_ROOT)/,$(filter %.v,$(CHV_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(CHV_ROOT)/,$(subst +, ,$(patsubst +incdir+%,%,$(filter +incdir+%,$(CHV_WORDS)))))
export VERILOG_DEFINES = -D CHV_SRAM_MACROS $(addprefix -D ,$(patsubst +define+%,%,$(filter +define+%,$(CHV_WORDS))))
export SDC_FILE = $(CHV_ROOT)/syn/chv_top.sdc

# the post-processor has a top level and constraints of its own
ifneq ($(filter osd_%,$(CHV_BUILD)),)
export DESIGN_NAME = chv_osd_top
export SDC_FILE = $(CHV_ROOT)/syn/chv_osd_top.sdc
endif

# units stay apart in the builds that are proved unit by unit
ifneq ($(filter $(CHV_BUILD),$(CHV_UNIT_BUILDS)),)
export OPENROAD_HIERARCHICAL = 1
endif

# macros
export ADDITIONAL_LEFS = $(SRAM_LEFS)
export ADDITIONAL_GDS = $(SRAM_GDS)
export ADDITIONAL_SLOW_LIBS = $(SRAM_SLOW_LIBS)
export ADDITIONAL_FAST_LIBS = $(SRAM_FAST_LIBS)
export ADDITIONAL_TYP_LIBS = $(SRAM_TYP_LIBS)
export MACRO_PLACE_HALO = 20 20

# corners and floorplan
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# repair setup to 0.5 ns so that hold buffers and detailed routing keep it
# positive, because the reduced build's macro-to-decode paths ended 0.6 ns
# short at the slow corner with no margin
export SETUP_SLACK_MARGIN = 0.5
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.6

# the reduced build with the same-row forward crowded global routing round the
# prior and flag macros of chv_code (291% of capacity), so it gets a larger die,
# a lower density and a wider halo, the settings of its passing layout on 8c97e73
ifeq ($(CHV_BUILD),reduced)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.5
export MACRO_PLACE_HALO = 40 40
endif
export USE_FILL = 1

# fill cells only, because the decap cells break rule M1.b in the kit's DRC deck
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# power grid with the macro supplies, reset timing and clock entries of kept
# modules before the clock tree
export CHV_LAYOUT = 1
export PDN_TCL = $(CHV_ROOT)/syn/pdn.tcl
export PRE_CTS_TCL = $(CHV_ROOT)/syn/pre_cts.tcl
export POST_FINAL_REPORT_TCL = $(CHV_ROOT)/syn/signoff.tcl
