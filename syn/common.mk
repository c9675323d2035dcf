export PLATFORM = asap7

ifndef OZK_ROOT
OZK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

# unit
export DESIGN_NAME = $(UNIT_TOP)
export DESIGN_NICKNAME = $(UNIT_TOP)
export VERILOG_FILES = $(addprefix $(OZK_ROOT)/rtl/,$(UNIT_SOURCES))
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(OZK_ROOT)/syn/constraint.sdc

# frontend and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# worst slack per corner and unrouted nets, read by scripts/flow_report.py
export POST_FINAL_REPORT_TCL = $(OZK_ROOT)/syn/finish.tcl

# floorplan
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
