# Tupiza-IMD build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := tpz_top
RTL_F := rtl/tpz.f
CHK_F := rtl/chk/chk.f

# COVERAGE=1 builds and runs the top-level testbench with coverage counters (dv/tb/top.mk)
COVERAGE ?= 0

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test mutants clean
all: lint test elab

lint: lint-verilator lint-slang

# The design alone, then with the bound checkers of the simulation build
lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) rtl/lint/waivers.vlt
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) -f $(CHK_F) rtl/lint/waivers.vlt

# useless-cast is off because explicit width casts are kept for Verilator's width checks
lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) -Wextra -Wno-useless-cast -Werror
	$(SLANG) --top $(TOP) -f $(RTL_F) -f $(CHK_F) -Wextra -Wno-useless-cast -Werror

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Mutants of the units whose own tests run; tpz_pre joins with its testbench
MUTANT_UNITS ?= ctl,fetch,rmd,rdo,tree,out
mutants:
	python3 dv/scripts/mutants.py --build $(BUILD) run --units $(MUTANT_UNITS) --jobs $(JOBS)

# Unit and top-level tests add their rules here
include $(wildcard dv/*/*.mk dv/units/*/*.mk syn/*.mk)

clean:
	rm -rf $(BUILD)
