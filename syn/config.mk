SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_ROOT := $(abspath $(SYN_DIR)/../rtl)

# file lists are nested with -F, paths relative to the list
define syn_expand_list
$(foreach word,$(filter-out -F,$(shell cat $(1))),$(if $(filter %.f,$(word)),$(call syn_expand_list,$(dir $(1))$(word)),$(abspath $(dir $(1))$(word))))
endef

export PLATFORM    = asap7
export DESIGN_NAME = wrc_top
export DESIGN_NICKNAME ?= wrc_top

export VERILOG_FILES       := $(call syn_expand_list,$(RTL_ROOT)/wrc_top.f)
export VERILOG_INCLUDE_DIRS = $(RTL_ROOT)
export SDC_FILE             = $(SYN_DIR)/wrc_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# the ram wrappers instantiate these for every array over 4,096 bits
SYN_MACROS := fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE   =

# black boxes are timed from the netlists of their own runs, linked by syn/timing.tcl. the bank
# leaves its engines out, and the linked top leaves out every unit (SYN_TOP_BLACKBOXES).
# the one-run top reads the engine once for its four lanes (SYN_SHARED_MODULES).
# a layout run of a parent's own logic cuts out the units of PNR_CUT, which have runs of their own
export PNR_CUT ?=
ifneq ($(PNR_CUT),)
export SYNTH_BLACKBOXES = $(PNR_CUT)
else ifeq ($(DESIGN_NAME),wrc_detector_bank)
export SYNTH_BLACKBOXES = wrc_sova_engine
else ifeq ($(DESIGN_NAME),wrc_top)
ifneq ($(SYN_TOP_BLACKBOXES),)
export SYNTH_BLACKBOXES = $(SYN_TOP_BLACKBOXES)
else
export SYNTH_BLACKBOXES   = wrc_sova_engine
export SYN_SHARED_MODULES = wrc_sova_engine
endif
endif
ifneq ($(SYNTH_BLACKBOXES),)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/black_boxes.tcl
endif

# layout (make pnr). the floorplan times every path but the reset's, see floorplan_reset_untimed.tcl
export CORE_UTILIZATION  ?= 45
export PLACE_DENSITY     ?= 0.60
export SKIP_LAST_GASP    ?= 1
export PRE_FLOORPLAN_TCL  = $(SYN_DIR)/floorplan_reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/floorplan_reset_timed.tcl
