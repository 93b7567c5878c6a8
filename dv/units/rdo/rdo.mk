# tpz_rdo unit testbench

$(eval $(call unit_tb_rules,rdo,RDO))

# The same testbench against a behavioural stand-in that codes every job through the model, so a failure of
# the testbench itself shows up without the unit. Not part of test.
RDO_STANDIN_DIR := $(BUILD)/rdo_standin
RDO_STANDIN_BIN := $(RDO_STANDIN_DIR)/obj/tpz_rdo_tb

.PHONY: test-rdo-standin
$(RDO_STANDIN_BIN): dv/units/rdo/tb_rdo.cpp dv/units/rdo/tpz_rdo_tb.sv dv/units/rdo/tpz_rdo_standin.sv \
		dv/units/rdo/standin_dpi.cpp $(RDO_TB_MODEL_LIB) $(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv) \
		rtl/rdo/tpz_rdo_pkg.sv $(UNIT_TB_COMMON)
	$(call unit_tb_build,tpz_rdo_tb,$(RDO_STANDIN_DIR),$(RDO_TB_JOBS),$(RDO_TB_MODEL_LIB),\
		rtl/pkg/tpz_pkg.sv rtl/rdo/tpz_rdo_pkg.sv $(wildcard rtl/if/*.sv) dv/units/rdo/tpz_rdo_standin.sv \
		dv/units/rdo/tpz_rdo_tb.sv,\
		dv/units/rdo/tb_rdo.cpp dv/units/rdo/standin_dpi.cpp)

test-rdo-standin: $(RDO_STANDIN_BIN)
	$(RDO_STANDIN_BIN) +verilator+rand+reset+2
