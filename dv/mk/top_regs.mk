TESTS += top_regs
TOP_REGS_ARGS := +TEST=regs $(TOP_TB_RUN_FLAGS) +MAX_CYCLES=20000

.PHONY: test-top_regs
test-top_regs: $(TOP_TB_MACRO)
	$(call top_tb_run,top_regs,$(TOP_TB_MACRO),$(TOP_REGS_ARGS))

# The same test on a Macro harness that compiles no other test body, which
# builds far quicker than the full harness. It is the mutant target of the
# register block. It is not in make test, and make mutants runs it unmutated
# before the rows.
TOP_REGS_ONLY_DIR := $(TOP_TB_DIR)/only_regs
TOP_REGS_ONLY_TB := $(TOP_REGS_ONLY_DIR)/Vozk_tb_top

$(TOP_REGS_ONLY_TB): $(RTL_MACRO_F) $(wildcard rtl/*.sv) $(TOP_TB_SOURCES)
	@mkdir -p $(TOP_REGS_ONLY_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TOP_TB_CFLAGS) --timescale 1ns/1ps '+define+OZK_TB_ONLY="regs"' \
	  -f $(RTL_MACRO_F) -f dv/tb/top/ozk_tb_top.f --top-module ozk_tb_top -Mdir $(TOP_REGS_ONLY_DIR) \
	  -o Vozk_tb_top $(TOP_TB_SPLIT) > $(TOP_REGS_ONLY_DIR).log 2>&1 \
	  || { tail -40 $(TOP_REGS_ONLY_DIR).log; exit 1; }

.PHONY: test-top_regs_only
test-top_regs_only: $(TOP_REGS_ONLY_TB)
	$(call top_tb_run,top_regs_only,$(TOP_REGS_ONLY_TB),$(TOP_REGS_ARGS))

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
