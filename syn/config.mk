# layout of one unit at a time under OpenROAD-flow-scripts
SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM        = asap7
export DESIGN_NAME    ?= en_merge
export DESIGN_NICKNAME = enna_ec_$(DESIGN_NAME)

# sources from the unit's file list, with the shared blocks that some lists leave to the top level
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/, $(sort \
                         $(shell grep -hv '^+incdir' $(REPO_ROOT)/rtl/common.f $(REPO_ROOT)/rtl/$(DESIGN_NAME).f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export SDC_FILE      = $(SYN_DIR)/constraints.sdc

# parity buffers of en_rs at 64 words a row in place of 256 (shards of up to 4 KiB)
ifeq ($(DESIGN_NAME),en_rs)
export VERILOG_TOP_PARAMS = WORD_W 7
endif

# slow and fast corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY  = fake.*

# The register file macros bring their 210 signal pins out on M4 along one long edge. Cells are
# kept 10 um off every macro, the platform's own default, so that these pins have room to escape.
export MACRO_PLACE_HALO = 10 10

# macros lined up with the routing tracks
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_snap.tcl

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# slack at each corner and open nets, for the summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_report.tcl

# second hold repair behind the clock tree, and a third at the macro inputs on the global routes
export POST_CTS_TCL = $(SYN_DIR)/cts_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/grt_hold.tcl

# release of reset timed from the clock tree on, after placement has buffered the net
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl

# repair hold to 20 ps beyond the check, because routing after the last repair takes a few ps back
export HOLD_SLACK_MARGIN = 20

# en_rs, en_get and en_dma take wide data inputs straight into registers (encode and decode data,
# record data, read data). Routing brought those paths in up to 23 ps faster at BC than the global
# route estimate in en_rs, and by more than 25 ps in en_get and en_dma.
ifneq ($(filter $(DESIGN_NAME),en_rs en_get en_dma),)
export HOLD_SLACK_MARGIN = 40
endif
