# Layout flow settings for abq_top on ASAP7

ABQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ABQ_FILELIST ?= $(ABQ_ROOT)/rtl/abq.f

export PLATFORM = asap7
export DESIGN_NAME ?= abq_top

# A unit laid out as its own top gets its own folders and the generic
# constraints of one unit
ifeq ($(DESIGN_NAME),abq_top)
export DESIGN_NICKNAME = abq
ABQ_SDC = abq.sdc
else
export DESIGN_NICKNAME = $(DESIGN_NAME)
ABQ_SDC = abq_unit.sdc
endif

# Sources in the order of the file list; the macro models stay out
export VERILOG_FILES = $(filter-out %/models/%,$(addprefix $(dir $(ABQ_FILELIST)),\
  $(shell sed -e 's@//.*@@' -e 's@#.*@@' $(ABQ_FILELIST) | grep -v '^[[:space:]]*[-+]')))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(ABQ_ROOT)/syn/$(ABQ_SDC)

# Macros the RAM wrappers may pick; each has a LEF and a Liberty file in the
# platform, and rtl/models holds our simulation model of each
ABQ_MACROS = fakeram_256x128 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ABQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ABQ_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners: setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The register file's ports outnumber the pin
# positions of a core at 40%, so its core is made larger.
ifeq ($(DESIGN_NAME),abq_csr)
export CORE_UTILIZATION = 35
else
export CORE_UTILIZATION = 40
endif
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55

# Units have wide interface ports and small cores, so pins may take every
# track of the edge, not every second one
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Slack at both corners and unrouted nets, for the layout check
export POST_FINAL_REPORT_TCL = $(ABQ_ROOT)/syn/final_checks.tcl
