# DESIGN
CJ_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CJ_TOP ?= cj_roe_top
CJ_NICKNAME ?= $(CJ_TOP)
CJ_PARAMS ?=
CJ_BLACKBOXES ?=

export PLATFORM = asap7
export DESIGN_NAME = $(CJ_TOP)
export DESIGN_NICKNAME = $(CJ_NICKNAME)
export VERILOG_TOP_PARAMS = $(CJ_PARAMS)
export SYNTH_BLACKBOXES = $(CJ_BLACKBOXES)

export VERILOG_FILES = $(subst $${CJ_ROOT},$(CJ_ROOT),$(filter-out +incdir%,$(shell cat $(CJ_ROOT)/rtl/cj_roe_top.f)))
export VERILOG_INCLUDE_DIRS = $(CJ_ROOT)/rtl/include
export VERILOG_DEFINES = -D CJ_SYNTH_MACROS
export SDC_FILE = $(CJ_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The flow's hierarchy cost pass stops on a black box, so the top-level
# shell of the hierarchical build, with the units as black boxes, is flat.
export SYNTH_HIERARCHICAL = $(if $(CJ_BLACKBOXES),0,1)

# The platform adder map gives ripple chains at this clock, so it is left
# empty and yosys keeps its own carry-lookahead adders.
export ADDER_MAP_FILE :=

# MACROS
CJ_MACROS = fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(CJ_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CJ_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# TIMING REPAIR
# Hold is repaired to 20 ps above zero, because a repair to zero left the
# routed cj_prs_rxq 7.6 ps short at BC.
export HOLD_SLACK_MARGIN ?= 20
export PRE_CTS_TCL = $(CJ_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(CJ_ROOT)/syn/hold_buffers.tcl
