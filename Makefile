# Tupiza-IMD build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TOP := tpz_top
RTL_F := rtl/tpz.f
CHK_F := rtl/chk/chk.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test mutants synth pnr clean
all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) rtl/lint/waivers.vlt

lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) -Weverything -Wno-unused-but-set-net -Wno-unused-def

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# Unit and top-level tests add their rules here
include $(wildcard dv/*/*.mk dv/units/*/*.mk)

clean:
	rm -rf $(BUILD)
