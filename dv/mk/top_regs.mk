TESTS += top_regs

.PHONY: test-top_regs
test-top_regs: $(TOP_TB_MACRO)
	$(call top_tb_run,top_regs,$(TOP_TB_MACRO),+TEST=regs $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000)

# C register header against the RTL package: offsets, interrupt bits and codes
REGS_HEADER_DIR := $(BUILD)/regs_header
TESTS += regs_header

$(REGS_HEADER_DIR)/obj/Vozk_tb_regs_header: rtl/ozk_pkg.sv sw/ozk_dpd_regs.h \
  dv/tb/seq/ozk_tb_regs_header.sv dv/tb/seq/ozk_regs_header.cpp
	@mkdir -p $(REGS_HEADER_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) rtl/ozk_pkg.sv dv/tb/seq/ozk_tb_regs_header.sv \
	  dv/tb/seq/ozk_regs_header.cpp -CFLAGS -I$(CURDIR)/sw --top-module ozk_tb_regs_header \
	  -Mdir $(REGS_HEADER_DIR)/obj -o Vozk_tb_regs_header > $(REGS_HEADER_DIR)/build.log 2>&1 \
	  || { tail -40 $(REGS_HEADER_DIR)/build.log; exit 1; }

.PHONY: test-regs_header
test-regs_header: $(REGS_HEADER_DIR)/obj/Vozk_tb_regs_header
	@cd $(REGS_HEADER_DIR) && set -o pipefail && ./obj/Vozk_tb_regs_header 2>&1 | tee sim.log
	@grep -q '^PASS regs_header:' $(REGS_HEADER_DIR)/sim.log
