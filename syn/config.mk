# Jinan-PMC layout settings for OpenROAD-flow-scripts

syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM         = asap7
export DESIGN_NAME     ?= jpm_csr
export DESIGN_NICKNAME  = jpm
export VERILOG_FILES    = $(addprefix $(syn_dir)/../,$(shell cat $(syn_dir)/../rtl/jpm.f))
export SDC_FILE         = $(syn_dir)/jpm_top.sdc

# Corners
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers
jpm_macros              = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 \
                          fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(jpm_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(jpm_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and effort
export NUM_CORES        ?= 2
ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 50
endif
export PLACE_DENSITY    ?= 0.60

# Hooks
export LAYER_PARASITICS_FILE = $(syn_dir)/corner_modes.tcl
export PRE_CTS_TCL           = $(syn_dir)/time_reset.tcl
export POST_GLOBAL_ROUTE_TCL = $(syn_dir)/report_corners.tcl
export POST_FINAL_REPORT_TCL = $(syn_dir)/report_layout.tcl
