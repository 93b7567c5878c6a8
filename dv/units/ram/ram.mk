# RAM wrapper unit test and the macro mapping check

RAM_TB_DIR := $(BUILD)/ram_tb
RAM_TB_BIN := $(RAM_TB_DIR)/beh/tb_ram
RAM_TB_SYN_LIB := $(RAM_TB_DIR)/syn/Vram_syn__ALL.a
RAM_TB_RTL := rtl/mem/tpz_ram_1rw.sv rtl/mem/tpz_ram_1r1w.sv
RAM_TB_MACRO_RTL := rtl/mem/tpz_ram_macro_pkg.sv rtl/mem/tpz_ram_1rw_macro.sv rtl/mem/tpz_ram_1r1w_macro.sv \
	rtl/mem/tpz_ram_1rw_tiled.sv rtl/mem/tpz_ram_1r1w_tiled.sv dv/units/ram/fakeram_models.sv
RAM_TB_FLAGS := --cc --build -j $(JOBS) --assert -Wall -Wno-DECLFILENAME \
	--x-assign unique --x-initial unique -O3 --top-module tpz_ram_tb
RAM_TB_SEED ?= 1
RAM_MAP_DIR := $(BUILD)/ram_map

.PHONY: test-ram ram-tb ram-map-check
test: test-ram

ram-tb: $(RAM_TB_BIN)

# The macro build is a library that the behavioural build links, so one program runs both
$(RAM_TB_SYN_LIB): $(RAM_TB_MACRO_RTL) $(RAM_TB_RTL) dv/units/ram/tpz_ram_tb.sv
	@mkdir -p $(RAM_TB_DIR)
	$(VERILATOR) $(RAM_TB_FLAGS) +define+SYNTHESIS --prefix Vram_syn -Mdir $(RAM_TB_DIR)/syn \
		$(RAM_TB_MACRO_RTL) $(RAM_TB_RTL) dv/units/ram/tpz_ram_tb.sv

$(RAM_TB_BIN): $(RAM_TB_SYN_LIB) $(RAM_TB_RTL) dv/units/ram/tpz_ram_tb.sv dv/units/ram/tb_ram.cpp
	$(VERILATOR) $(RAM_TB_FLAGS) --exe --prefix Vram_beh -Mdir $(RAM_TB_DIR)/beh -o tb_ram \
		$(RAM_TB_RTL) dv/units/ram/tpz_ram_tb.sv \
		-CFLAGS "-O2 -std=c++17 -I$(abspath $(RAM_TB_DIR)/syn)" \
		-LDFLAGS "$(abspath $(RAM_TB_SYN_LIB)) $(abspath $(RAM_TB_DIR)/syn/libverilated.a)" \
		$(CURDIR)/dv/units/ram/tb_ram.cpp

test-ram: $(RAM_TB_BIN)
	$(RAM_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(RAM_TB_SEED) +seed=$(RAM_TB_SEED) \
		| tee $(RAM_TB_DIR)/test-ram.log; exit $${PIPESTATUS[0]}

# Elaborates the synthesis view against the macro blackboxes. It takes over a minute, so test leaves it out.
ram-map-check:
	@mkdir -p $(RAM_MAP_DIR)
	time $(YOSYS) -q -l $(RAM_MAP_DIR)/yosys.log -c dv/units/ram/ram_map.tcl
