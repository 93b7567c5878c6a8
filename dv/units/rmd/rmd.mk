# tpz_rmd unit testbench

RMD_TB_DIR := $(BUILD)/rmd_tb
RMD_TB_BIN := $(RMD_TB_DIR)/obj/tpz_rmd_tb
RMD_TB_JOBS ?= 2
RMD_TB_MODEL_LIB ?= $(BUILD)/model/libtpzmodel.a
RMD_TB_CHK := $(wildcard rtl/chk/tpz_rmd_chk.sv rtl/chk/tpz_rmd_bind.sv)
RMD_TB_RTL_F ?= rtl/pkg/tpz_pkg.sv $(wildcard rtl/if/*.sv) $(wildcard rtl/mem/*.sv) \
	-f rtl/rmd/rmd.f $(RMD_TB_CHK)

.PHONY: test-rmd rmd-tb
test: test-rmd

rmd-tb: $(RMD_TB_BIN)

$(RMD_TB_BIN): dv/units/rmd/tb_rmd.cpp dv/units/rmd/tpz_rmd_tb.sv $(RMD_TB_MODEL_LIB) \
		$(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv rtl/mem/*.sv rtl/rmd/*) $(RMD_TB_CHK)
	@mkdir -p $(RMD_TB_DIR)
	$(VERILATOR) --cc --exe --build -j $(RMD_TB_JOBS) --assert -Wno-fatal \
		--x-assign unique --x-initial unique -O3 \
		--top-module tpz_rmd_tb -Mdir $(RMD_TB_DIR)/obj -o tpz_rmd_tb \
		$(RMD_TB_RTL_F) dv/units/rmd/tpz_rmd_tb.sv \
		-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model" \
		-LDFLAGS "$(abspath $(RMD_TB_MODEL_LIB))" \
		$(CURDIR)/dv/units/rmd/tb_rmd.cpp

test-rmd: $(RMD_TB_BIN)
	python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(RMD_TB_DIR)/logs \
		--jobs $(RMD_TB_JOBS) --timeout 300 dv/tests/rmd_tests.txt
