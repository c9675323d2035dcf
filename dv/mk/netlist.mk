IVERILOG ?= iverilog
VVP ?= vvp
NETLIST_UNIT_DIR := $(BUILD)/netlist_lut_gen
NETLIST_LUT_GEN ?= $(abspath $(FLOW_WORK))/lut_gen/results/asap7/ozk_lut_gen/base/6_final.v
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: netlist-lut_gen
# The netlist has no parameters left, so the module header gets back the
# BRANCHES parameter that the testbench sets. A netlist of another size fails
# on the entry count.
netlist-lut_gen:
	@test -f $(NETLIST_LUT_GEN) || { echo "netlist-lut_gen: no netlist $(NETLIST_LUT_GEN)"; exit 1; }
	@mkdir -p $(NETLIST_UNIT_DIR)
	$(PYTHON) dv/tb/lut_gen/gen_lut_cases.py --out $(NETLIST_UNIT_DIR) --branches 12
	sed 's/^module ozk_lut_gen(/module ozk_lut_gen #(parameter int BRANCHES = 12) (/' \
	  $(NETLIST_LUT_GEN) > $(NETLIST_UNIT_DIR)/netlist.v
	@grep -q '^module ozk_lut_gen #(parameter' $(NETLIST_UNIT_DIR)/netlist.v \
	  || { echo "netlist-lut_gen: no ozk_lut_gen module in $(NETLIST_LUT_GEN)"; exit 1; }
	$(IVERILOG) -g2012 -gno-specify -o $(NETLIST_UNIT_DIR)/tb.vvp -I$(NETLIST_UNIT_DIR) \
	  rtl/ozk_pkg.sv dv/tb/lut_gen/tb_lut_gen.sv $(NETLIST_UNIT_DIR)/netlist.v \
	  $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v
	@set -o pipefail; cd $(NETLIST_UNIT_DIR) && timeout 3600 $(VVP) -n tb.vvp | tee run.log
	@grep -q '^PASS lut_gen_unit' $(NETLIST_UNIT_DIR)/run.log
