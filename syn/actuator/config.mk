UNIT_TOP = ozk_actuator
UNIT_SOURCES = \
  ozk_pkg.sv \
  ozk_select_ctrl.sv \
  ozk_cordic_mag.sv \
  ozk_tap_line.sv \
  ozk_lut_branch.sv \
  ozk_adder_tree.sv \
  ozk_peak_limiter.sv \
  ozk_actuator.sv
UNIT_PARAMS = BRANCHES 12

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# each LUT branch is mapped on its own with the short mapping script, because
# one flat netlist of twelve branches does not map in reasonable time
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ABC_AREA = 1
