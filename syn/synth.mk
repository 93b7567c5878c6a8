# Synthesis and pre-placement timing with the OpenROAD flow for ASAP7

# The flow runs in work folders under the build folder. SYN_RTL_ROOT can
# name another checkout of the RTL, and SYN_FLOW_ARGS passes settings to the
# flow. SYN_MEMORY_KB caps the virtual memory of every flow step, so a mapper
# that runs away fails alone instead of starving the machine.
SYN_RTL_ROOT ?= $(CURDIR)
SYN_FLOW_ARGS ?=
SYN_MEMORY_KB ?= 8000000
# The stitched timing run holds the whole netlist and ran out of memory at
# 8 GB, so it has a cap of its own.
SYN_TIME_MEMORY_KB ?= 12000000

# make synth: the whole design, elaborated once and synthesized block by block
# (SYN_JOBS blocks at a time), then timed as one stitched netlist. A block is
# an instance path below tpz_top, and everything under it that is not a block
# of its own goes into its netlist. Instances of the same elaborated text are
# synthesized once.
SYN_WORK ?= $(abspath $(BUILD))/synth-work
SYN_REPORTS = $(abspath $(BUILD))/synth
SYN_JOBS ?= 1
SYN_LANE_BLOCKS = pred short_fwd fwd_row fwd_turn fwd_col quant rate dequant \
                  inv_col inv_turn inv_row short_inv recon loop scratch results \
                  loop.u_pred loop.u_fwd loop.u_quant loop.u_rate loop.u_dequant \
                  loop.u_inv loop.u_recon
SYN_BLOCKS ?= u_ctl u_fetch u_pre u_out \
              u_rmd u_rmd.u_gather u_rmd.u_score u_rmd.u_pred u_rmd.u_satd \
              u_tree u_tree.u_eval u_tree.u_lanes u_tree.u_edge \
              u_rdo u_rdo.u_lane0 u_rdo.u_lane1 \
              $(foreach lane,0 1,$(foreach block,$(SYN_LANE_BLOCKS),u_rdo.u_lane$(lane).u_$(block)))
SYN_SPLIT = $(SYN_WORK)/blocks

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
syn_flow = env MAKEFLAGS= $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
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

.PHONY: synth synth-elab synth-blocks synth-time synth-unit synth-clean syn-check-flow
syn-check-flow:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "FLOW_HOME does not point to an OpenROAD flow with asap7"; exit 1; }

# Elaboration and split, the blocks, then timing and the summary. A block that
# fails leaves the others running, and its netlist is then missing from the
# timing run, which fails the target at the end. synth-blocks and synth-time
# can be run again on their own to finish the blocks that failed.
synth: syn-check-flow
	rm -rf $(SYN_WORK) $(SYN_REPORTS)
	$(MAKE) synth-elab
	-$(MAKE) -k -j$(SYN_JOBS) synth-blocks
	$(MAKE) synth-time

synth-elab: syn-check-flow
	rm -rf $(SYN_WORK)/elab $(SYN_SPLIT)
	mkdir -p $(SYN_WORK)/elab $(SYN_REPORTS)
	ulimit -v $(SYN_MEMORY_KB); \
	$(call syn_flow,$(SYN_WORK)/elab,) do-yosys-canonicalize > $(SYN_REPORTS)/elab.log 2>&1 \
	  || { tail -n 30 $(SYN_REPORTS)/elab.log; exit 1; }
	python3 syn/split_blocks.py $(SYN_WORK)/elab/results/asap7/tpz/base/1_1_yosys_canonicalize.rtlil \
	  tpz_top $(SYN_SPLIT) $(SYN_BLOCKS)

synth-time: syn-check-flow
	mkdir -p $(SYN_REPORTS) $(SYN_WORK)/elab
	rm -f $(SYN_REPORTS)/*.rpt $(SYN_REPORTS)/slack.txt $(SYN_REPORTS)/summary.txt
	ulimit -v $(SYN_TIME_MEMORY_KB); \
	TPZ_LIBS="$$($(call syn_flow,$(SYN_WORK)/elab,) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	TPZ_NETLISTS="$(wildcard $(SYN_WORK)/*/results/asap7/tpz/base/1_2_yosys.v)" \
	TPZ_SDC=$(CURDIR)/syn/tpz_top.sdc TPZ_REPORT_DIR=$(SYN_REPORTS) \
	TPZ_BLOCK_PATHS="$(subst .,/,$(SYN_BLOCKS))" \
	/usr/bin/time -f "%e %M" -o $(SYN_REPORTS)/timing.time sta -no_init -no_splash -exit syn/stitch.tcl \
	  > $(SYN_REPORTS)/timing.log 2>&1 || tail -n 30 $(SYN_REPORTS)/timing.log
	python3 syn/synth_summary.py $(SYN_WORK) $(SYN_REPORTS)
	@echo "RTL in $(abspath $(SYN_RTL_ROOT))"
	@echo "Worst paths:"
	@cat $(SYN_REPORTS)/paths.rpt
	@echo "Worst path into each register bus:"
	@cat $(SYN_REPORTS)/buses.rpt

# Parents before the blocks below them, the top first, because a missing
# block leaves everything below it unlinked. A run stopped early can then
# still be timed over the levels it finished.
SYN_BLOCK_ORDER = $(if $(wildcard $(SYN_SPLIT)/blocks.txt),$(shell \
  awk '{ depth = ($$1 == ".") ? -1 : gsub(/\./, "", $$1); print depth, NR, $$2 }' $(SYN_SPLIT)/blocks.txt \
  | sort -n -k1,1 -k2,2 | awk '!seen[$$3]++ { print $$3 }'))
synth-blocks: $(foreach name,$(SYN_BLOCK_ORDER),$(SYN_WORK)/$(name)/done)

$(SYN_WORK)/%/done: $(SYN_SPLIT)/%.il
	rm -rf $(SYN_WORK)/$*
	mkdir -p $(SYN_WORK)/$*/results/asap7/tpz/base
	cp $< $(SYN_WORK)/$*/results/asap7/tpz/base/1_1_yosys_canonicalize.rtlil
	ulimit -v $(SYN_MEMORY_KB); \
	/usr/bin/time -f "%e %M" -o $(SYN_WORK)/$*/time.txt \
	  $(call syn_flow,$(SYN_WORK)/$*,TPZ_BLOCK=$*) do-yosys > $(SYN_WORK)/$*/flow.log 2>&1 \
	  || { echo "synth: block $* failed"; tail -n 5 $(SYN_WORK)/$*/flow.log; exit 1; }
	touch $@

synth-unit: syn-check-flow
	rm -rf $(SYN_UNIT_WORK)
	mkdir -p $(SYN_UNIT_WORK)
	python3 syn/unit_top.py $(abspath $(SYN_RTL_ROOT)) $(SYN_UNIT) $(SYN_UNIT_TOP) \
	  $(foreach module,$(SYN_STUBS),--stub $(module))
	$(call syn_run,$(SYN_UNIT_WORK),$(SYN_UNIT_REPORTS),TPZ_UNIT=$(SYN_UNIT) TPZ_UNIT_FILE=$(SYN_UNIT_TOP) TPZ_STUBS="$(SYN_STUBS)")

synth-clean:
	rm -rf $(SYN_WORK)
