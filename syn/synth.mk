# Synthesis and pre-placement timing of tpz_top with the OpenROAD flow

# The flow runs in a work folder under the build folder. SYN_RTL_ROOT can
# name another checkout of the RTL, and SYN_FLOW_ARGS passes settings to the
# flow (for example SYNTH_HIERARCHICAL=0).
SYN_RTL_ROOT ?= $(CURDIR)
SYN_WORK ?= $(abspath $(BUILD))/synth-work
SYN_FLOW_ARGS ?=
SYN_REPORTS = $(abspath $(BUILD))/synth
SYN_FLOW_REPORTS = $(SYN_WORK)/reports/asap7/tpz/base

# MAKEFLAGS is cleared because our own command-line variables (BUILD, TOP)
# must not reach the flow's makefile.
SYN_FLOW = MAKEFLAGS= $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
	WORK_HOME=$(SYN_WORK) \
	TPZ_RTL_ROOT=$(abspath $(SYN_RTL_ROOT)) \
	$(SYN_FLOW_ARGS)

.PHONY: synth synth-clean
synth:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not point to an OpenROAD flow with asap7"; exit 1; }
	rm -rf $(SYN_REPORTS)
	mkdir -p $(SYN_WORK) $(SYN_REPORTS)
	start=$$(date +%s); \
	$(SYN_FLOW) synth > $(SYN_REPORTS)/flow.log 2>&1 || { tail -n 30 $(SYN_REPORTS)/flow.log; exit 1; }; \
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl TPZ_REPORT_DIR=$(SYN_REPORTS) \
	  > $(SYN_REPORTS)/timing.log 2>&1 || { tail -n 30 $(SYN_REPORTS)/timing.log; exit 1; }; \
	test -s $(SYN_REPORTS)/summary.txt && test -s $(SYN_REPORTS)/paths.rpt || { echo "synth: reports missing"; exit 1; }; \
	! grep -q "^worst slack  none" $(SYN_REPORTS)/summary.txt || { echo "synth: no timed path"; exit 1; }; \
	echo "run time     $$(( ($$(date +%s) - start) / 60 )) min" >> $(SYN_REPORTS)/summary.txt
	cp $(SYN_FLOW_REPORTS)/synth_stat.txt $(SYN_REPORTS)/
	@echo "make synth $(SYN_FLOW_ARGS), RTL in $(abspath $(SYN_RTL_ROOT))"
	@cat $(SYN_REPORTS)/summary.txt
	@echo "Worst paths:"
	@cat $(SYN_REPORTS)/paths.rpt

synth-clean:
	rm -rf $(SYN_WORK)/results/asap7/tpz $(SYN_WORK)/logs/asap7/tpz \
	  $(SYN_WORK)/reports/asap7/tpz $(SYN_WORK)/objects/asap7/tpz
