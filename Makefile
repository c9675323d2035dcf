# Ozark-DPD build and verification targets

SHELL := /bin/bash
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator

RTL_MACRO_F := rtl/ozk_dpd_macro.f
RTL_SMALL_F := rtl/ozk_dpd_small.f

# simulation builds: optimized, assertions on, no -march=native
VERILATOR_SIM_FLAGS := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
  --threads 1 -j $(JOBS) -CFLAGS -O2

TESTS :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint test elab synth pnr mutants model clean

all: lint test elab

test:
	@$(PYTHON) scripts/run_tests.py --make "$(MAKE)" $(TESTS)

clean:
	rm -rf $(BUILD)
