# Synthesis and pre-placement timing with the OpenROAD flow for ASAP7

# The flow runs in a work folder under the build folder. SYN_RTL_ROOT can
# name another checkout of the RTL, and SYN_FLOW_ARGS passes settings to the
# flow (for example SYNTH_HIERARCHICAL=0). SYN_MEMORY_KB caps the virtual
# memory of every flow step, so a mapper that runs away fails alone instead of
# starving the machine.
SYN_RTL_ROOT ?= $(CURDIR)
SYN_FLOW_ARGS ?=
SYN_MEMORY_KB ?= 14000000

# make synth: the whole design
SYN_WORK ?= $(abspath $(BUILD))/synth-work
SYN_REPORTS = $(abspath $(BUILD))/synth

# make synth-unit: one unit behind a flat-port top, with SYN_STUBS replaced by
# flops at their ports (for example SYN_UNIT=tpz_tree SYN_STUBS=tpz_tree_edge)
SYN_UNIT ?= tpz_rdo
SYN_STUBS ?=
SYN_UNIT_WORK = $(abspath $(BUILD))/synth-work-$(SYN_UNIT)
SYN_UNIT_REPORTS = $(abspath $(BUILD))/synth-$(SYN_UNIT)
SYN_UNIT_TOP = $(SYN_UNIT_WORK)/$(SYN_UNIT)_flat.sv

# MAKEFLAGS is cleared because our own command-line variables (BUILD, TOP)
# must not reach the flow's makefile.
# $(call syn_flow,work folder,extra settings)
syn_flow = MAKEFLAGS= $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
	WORK_HOME=$(1) \
	TPZ_RTL_ROOT=$(abspath $(SYN_RTL_ROOT)) \
	$(2) $(SYN_FLOW_ARGS)

# Synthesis, then timing and the summary. Any failed step or missing report
# fails the target.
# $(call syn_run,work folder,reports folder,extra settings)
define syn_run
	rm -rf $(2)
	mkdir -p $(1) $(2)
	ulimit -v $(SYN_MEMORY_KB); \
	start=$$(date +%s); \
	$(call syn_flow,$(1),$(3)) synth > $(2)/flow.log 2>&1 || { tail -n 30 $(2)/flow.log; exit 1; }; \
	$(call syn_flow,$(1),$(3)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl TPZ_REPORT_DIR=$(2) \
	  > $(2)/timing.log 2>&1 || { tail -n 30 $(2)/timing.log; exit 1; }; \
	test -s $(2)/summary.txt && test -s $(2)/paths.rpt && test -s $(2)/buses.rpt || { echo "synth: reports missing"; exit 1; }; \
	! grep -q "^worst slack  none" $(2)/summary.txt || { echo "synth: no timed path"; exit 1; }; \
	echo "run time     $$(( ($$(date +%s) - start) / 60 )) min" >> $(2)/summary.txt
	cp $(1)/reports/asap7/tpz/base/synth_stat.txt $(2)/
	@echo "RTL in $(abspath $(SYN_RTL_ROOT)), flow settings: $(3) $(SYN_FLOW_ARGS)"
	@cat $(2)/summary.txt
	@echo "Worst paths:"
	@cat $(2)/paths.rpt
	@echo "Worst path into each register bus:"
	@cat $(2)/buses.rpt
endef

.PHONY: synth synth-unit synth-clean syn-check-flow
syn-check-flow:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not point to an OpenROAD flow with asap7"; exit 1; }

synth: syn-check-flow
	$(call syn_run,$(SYN_WORK),$(SYN_REPORTS))

synth-unit: syn-check-flow
	rm -rf $(SYN_UNIT_WORK)
	mkdir -p $(SYN_UNIT_WORK)
	python3 syn/unit_top.py $(abspath $(SYN_RTL_ROOT)) $(SYN_UNIT) $(SYN_UNIT_TOP) \
	  $(foreach module,$(SYN_STUBS),--stub $(module))
	$(call syn_run,$(SYN_UNIT_WORK),$(SYN_UNIT_REPORTS),TPZ_UNIT=$(SYN_UNIT) TPZ_UNIT_FILE=$(SYN_UNIT_TOP) TPZ_STUBS="$(SYN_STUBS)")

synth-clean:
	rm -rf $(SYN_WORK)/results/asap7/tpz $(SYN_WORK)/logs/asap7/tpz \
	  $(SYN_WORK)/reports/asap7/tpz $(SYN_WORK)/objects/asap7/tpz
