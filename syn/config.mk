# OpenROAD flow configuration, ASAP7

CW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select the whole design or one unit (CW_UNIT=req gives cw_req)
CW_UNIT ?=
CW_UNITS := db cmdq reg req net cmp axm gtrk rsp tlb ntf rcv

ifeq ($(CW_UNIT),)
export DESIGN_NAME = cw_rma
CW_RTL_LISTS := $(shell sed -n 's/^-f *//p' $(CW_ROOT)/rtl/cw_rma.f)
CW_TOP_FILES := $(shell grep -v '^[-+]' $(CW_ROOT)/rtl/cw_rma.f)
else
ifeq ($(filter $(CW_UNIT),$(CW_UNITS)),)
$(error CW_UNIT must be one of: $(CW_UNITS))
endif
export DESIGN_NAME = cw_$(CW_UNIT)
CW_RTL_LISTS := rtl/common/common.f rtl/$(CW_UNIT)/$(CW_UNIT).f
CW_TOP_FILES :=
endif

# Port clock latency in ps, the register insertion delay of the unit's own
# clock tree at its clock tree synthesis. cw_net's tree is about 290 ps at the
# slow corner and 180 ps at the fast one in its wider floorplan, and one value
# serves both, so it takes 250 ps to leave hold margin on its outputs at the
# fast corner. The other units keep the 150 ps measured on cw_cmdq.
CW_PORT_LATENCY_net := 250
export CW_PORT_LATENCY = $(or $(CW_PORT_LATENCY_$(CW_UNIT)),150)

export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7

# Sources from the shipped file lists
CW_RTL_FILES := $(foreach list,$(CW_RTL_LISTS),$(shell grep -v '^[-+]' $(CW_ROOT)/$(list))) \
  $(CW_TOP_FILES)

export VERILOG_FILES = $(addprefix $(CW_ROOT)/,$(CW_RTL_FILES)) \
  $(CW_ROOT)/rtl/common/cw_ram_1r1w_tiled.v
export VERILOG_INCLUDE_DIRS = $(CW_ROOT)/rtl/include

# Reduced sizes of the large units, used only with CW_REDUCED=1
CW_REDUCED ?= 0
CW_PNR_DEFINES_gtrk := -DCW_TAG_INDEX_W_SIZE=3
CW_PNR_DEFINES_cmp := -DCW_CMP_SLOTS_SIZE=2 -DCW_CMP_QUEUE_DEPTH_SIZE=2 -DCW_CMPRSP_BEATS_SIZE=2 \
  -DCW_CMPRSP_WSLOTS_SIZE=2
CW_PNR_DEFINES_rsp := -DCW_LAND_SLOT_W_SIZE=2 -DCW_HAZ_INDEX_W_SIZE=1 -DCW_RSP_WAIT_DEPTH_SIZE=2 \
  -DCW_OUT_FLITS_SIZE=2
CW_PNR_DEFINES_req := -DCW_REQ_SLOTS_SIZE=4 -DCW_REQ_CMD_DEPTH_SIZE=2 -DCW_REQ_FETCH_DEPTH_SIZE=2 \
  -DCW_OUT_FLITS_SIZE=2
CW_PNR_DEFINES := $(if $(filter 1,$(CW_REDUCED)),$(CW_PNR_DEFINES_$(CW_UNIT)))
export VERILOG_DEFINES = -DCW_ASAP7_MACROS $(CW_PNR_DEFINES)
export SDC_FILE = $(CW_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Map the whole engine with ABC's area script
# The speed script spent about three hours in technology mapping on the 480,000 cells of the
# whole engine. The units keep the speed script.
ifeq ($(CW_UNIT),)
export ABC_AREA = 1
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros
CW_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# cw_net's ten macros take a wider halo, so that the router has free tracks to
# reach their pins and the cells that read them (see syn/README.md, Layout)
CW_MACRO_HALO_net := 5 5
export MACRO_PLACE_HALO = $(or $(CW_MACRO_HALO_$(CW_UNIT)),2 2)

# Floorplan and placement
# cw_net is given a larger core for its ingress buffers' macros and the
# crossbar of flits between them (see syn/README.md, Layout)
CW_CORE_UTILIZATION_net := 30
export CORE_UTILIZATION = $(or $(CW_CORE_UTILIZATION_$(CW_UNIT)),40)
export PLACE_DENSITY = 0.60

# Allow pins on neighbouring tracks, because cw_axm and cw_reg have more than
# 2,500 port bits and the default two-track spacing does not fit them on the die edge
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Repair hold to a small positive margin at CTS and after global routing,
# because detailed routing adds wire delay that is not repaired afterwards.
# cw_db and cw_gtrk ended at 4.2 and 2.7 ps at BC with 20 ps, so they repair to 40.
CW_HOLD_MARGIN_db := 40
CW_HOLD_MARGIN_gtrk := 40
export HOLD_SLACK_MARGIN = $(or $(CW_HOLD_MARGIN_$(CW_UNIT)),20)
export SETUP_SLACK_MARGIN = 0

# Repair cw_net to 60 ps after global routing only. Its routed tree reached the
# launching registers about 40 ps earlier at BC than the estimate after global
# routing, which left an output 20.3 ps short of hold with the 20 ps margin. At
# CTS the estimated tree is later still, so a larger margin there spends the
# buffer limit on the inputs and stops the run (RSZ-0060 at 80 ps).
CW_ROUTE_HOLD_MARGIN_net := 60
export CW_ROUTE_HOLD_MARGIN = $(CW_ROUTE_HOLD_MARGIN_$(CW_UNIT))
export PRE_GLOBAL_ROUTE_TCL = $(CW_ROOT)/syn/route_hold_margin.tcl

# Detailed routing reuses the pin access points that global routing stored in
# the database instead of computing them a second time. The flow's own
# arguments for ASAP7 are kept (64 iterations, a DRC report every 5).
export DETAILED_ROUTE_ARGS = -droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -no_pin_access
