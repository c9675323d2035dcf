export PLATFORM = asap7
export DESIGN_NAME = ozk_actuator
export DESIGN_NICKNAME = ozk_actuator

ifndef OZK_ROOT
OZK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
endif

ACTUATOR_SOURCES = ozk_pkg.sv \
  ozk_select_ctrl.sv \
  ozk_cordic_mag.sv \
  ozk_tap_line.sv \
  ozk_lut_branch.sv \
  ozk_adder_tree.sv \
  ozk_peak_limiter.sv \
  ozk_actuator.sv

export VERILOG_FILES = $(addprefix $(OZK_ROOT)/rtl/,$(ACTUATOR_SOURCES))
export SDC_FILE = $(OZK_ROOT)/syn/actuator/constraint.sdc
export VERILOG_TOP_PARAMS = BRANCHES 12

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# each LUT branch is mapped on its own with the short mapping script, because
# one flat netlist of twelve branches does not map in reasonable time
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ABC_AREA = 1
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
