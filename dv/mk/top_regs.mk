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

# field table of the register tests, generated from the register description
REGS_TABLE := dv/tb/top/ozk_tb_regs_table.svh
REGS_TABLE_DIR := $(BUILD)/top_regs_table
TESTS += top_regs_table

.PHONY: regs-table test-top_regs_table
regs-table:
	$(PYTHON) dv/tb/top/ozk_tb_regs_table.py doc/registers.rst --out $(REGS_TABLE)

test-top_regs_table:
	@mkdir -p $(REGS_TABLE_DIR)
	@$(PYTHON) dv/tb/top/ozk_tb_regs_table.py doc/registers.rst --out $(REGS_TABLE_DIR)/ozk_tb_regs_table.svh
	@diff -u $(REGS_TABLE) $(REGS_TABLE_DIR)/ozk_tb_regs_table.svh \
	  || { echo "FAIL top_regs_table: $(REGS_TABLE) differs from the register description, run make regs-table"; exit 1; }
	@echo "PASS top_regs_table: $$(grep -c add_field $(REGS_TABLE)) fields as the register description gives them"
