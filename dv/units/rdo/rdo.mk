# tpz_rdo unit testbench

RDO_TB_DIR := $(BUILD)/rdo_tb
RDO_TB_BIN := $(RDO_TB_DIR)/obj/tpz_rdo_tb
RDO_TB_MODEL_LIB ?= $(BUILD)/model/libtpzmodel.a
RDO_TB_CHK := $(wildcard rtl/chk/tpz_rdo_chk.sv rtl/chk/tpz_rdo_bind.sv)
RDO_TB_RTL_F ?= rtl/pkg/tpz_pkg.sv $(wildcard rtl/if/*.sv) $(wildcard rtl/mem/*.sv) \
	-f rtl/rdo/rdo.f $(RDO_TB_CHK)

.PHONY: test-rdo rdo-tb
test: test-rdo

rdo-tb: $(RDO_TB_BIN)

# Stop with a plain message while the unit's file list is still empty
$(RDO_TB_BIN): dv/units/rdo/tb_rdo.cpp dv/units/rdo/tpz_rdo_tb.sv $(RDO_TB_MODEL_LIB) \
		$(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv rtl/mem/*.sv rtl/rdo/*) $(RDO_TB_CHK)
	@test -s rtl/rdo/rdo.f || { echo "rtl/rdo/rdo.f is empty"; exit 1; }
	@mkdir -p $(RDO_TB_DIR)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert -Wno-fatal \
		--x-assign unique --x-initial unique -O3 \
		--top-module tpz_rdo_tb -Mdir $(RDO_TB_DIR)/obj -o tpz_rdo_tb \
		$(RDO_TB_RTL_F) dv/units/rdo/tpz_rdo_tb.sv \
		-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
		-LDFLAGS "$(abspath $(RDO_TB_MODEL_LIB))" \
		$(CURDIR)/dv/units/rdo/tb_rdo.cpp

test-rdo: $(RDO_TB_BIN)
	$(RDO_TB_BIN) +verilator+rand+reset+2 | tee $(RDO_TB_DIR)/test-rdo.log; exit $${PIPESTATUS[0]}
