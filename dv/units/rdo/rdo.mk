# tpz_rdo unit testbench

RDO_TB_DIR := $(BUILD)/rdo_tb
RDO_TB_BIN := $(RDO_TB_DIR)/obj/tpz_rdo_tb
RDO_TB_JOBS ?= 2
RDO_TB_MODEL_LIB ?= $(BUILD)/model/libtpzmodel.a
RDO_TB_CHK := $(wildcard rtl/chk/tpz_rdo_chk.sv rtl/chk/tpz_rdo_bind.sv)
RDO_TB_RTL_F ?= rtl/pkg/tpz_pkg.sv $(wildcard rtl/if/*.sv) $(wildcard rtl/mem/*.sv) \
	-f rtl/rdo/rdo.f $(RDO_TB_CHK)

.PHONY: test-rdo rdo-tb
test: test-rdo

rdo-tb: $(RDO_TB_BIN)

$(RDO_TB_BIN): dv/units/rdo/tb_rdo.cpp dv/units/rdo/tpz_rdo_tb.sv $(RDO_TB_MODEL_LIB) \
		$(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv rtl/mem/*.sv rtl/rdo/*) $(RDO_TB_CHK)
	@test -s rtl/rdo/rdo.f || { echo "rtl/rdo/rdo.f is empty"; exit 1; }
	@mkdir -p $(RDO_TB_DIR)
	$(VERILATOR) --cc --exe --build -j $(RDO_TB_JOBS) --assert -Wno-fatal \
		--x-assign unique --x-initial unique -O3 \
		--top-module tpz_rdo_tb -Mdir $(RDO_TB_DIR)/obj -o tpz_rdo_tb \
		$(RDO_TB_RTL_F) dv/units/rdo/tpz_rdo_tb.sv \
		-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
		-LDFLAGS "$(abspath $(RDO_TB_MODEL_LIB))" \
		$(CURDIR)/dv/units/rdo/tb_rdo.cpp

# One process per test, so a hang or crash costs only its own test
test-rdo: $(RDO_TB_BIN)
	python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(RDO_TB_DIR)/logs \
		--jobs $(RDO_TB_JOBS) --timeout 300 dv/tests/rdo_tests.txt

# The same testbench against a behavioural stand-in that codes every job through the model, so a failure of
# the testbench itself shows up without the unit. Not part of test.
RDO_STANDIN_DIR := $(BUILD)/rdo_standin
RDO_STANDIN_BIN := $(RDO_STANDIN_DIR)/obj/tpz_rdo_tb

.PHONY: test-rdo-standin
$(RDO_STANDIN_BIN): dv/units/rdo/tb_rdo.cpp dv/units/rdo/tpz_rdo_tb.sv dv/units/rdo/tpz_rdo_standin.sv \
		dv/units/rdo/standin_dpi.cpp $(RDO_TB_MODEL_LIB) $(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv)
	@mkdir -p $(RDO_STANDIN_DIR)
	$(VERILATOR) --cc --exe --build -j $(RDO_TB_JOBS) --assert -Wno-fatal \
		--x-assign unique --x-initial unique -O3 \
		--top-module tpz_rdo_tb -Mdir $(RDO_STANDIN_DIR)/obj -o tpz_rdo_tb \
		rtl/pkg/tpz_pkg.sv $(wildcard rtl/if/*.sv) dv/units/rdo/tpz_rdo_standin.sv dv/units/rdo/tpz_rdo_tb.sv \
		-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
		-LDFLAGS "$(abspath $(RDO_TB_MODEL_LIB))" \
		$(CURDIR)/dv/units/rdo/tb_rdo.cpp $(CURDIR)/dv/units/rdo/standin_dpi.cpp

test-rdo-standin: $(RDO_STANDIN_BIN)
	$(RDO_STANDIN_BIN) +verilator+rand+reset+2
