# Top-level testbench: Verilator build of tpz_top with its checkers, and the test list

TOP_TB_DIR := $(BUILD)/top
TOP_TB_BIN := $(TOP_TB_DIR)/obj/tpz_top_tb
TOP_TB_RTL_F ?= -f $(RTL_F) -f $(CHK_F)
TOP_MODEL_LIB ?= $(BUILD)/model/libtpzmodel.a
TOP_MODEL_INC ?= $(CURDIR)/dv/model
PICS_STAMP := $(BUILD)/pics/.stamp
PERF_PICS_STAMP := $(BUILD)/pics/.perf-stamp
TEST_JOBS ?= $(JOBS)

# The generated model is large, so -O1 keeps the C++ build to a few minutes on two cores
# for a small loss of simulation speed
TOP_TB_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal \
	--x-assign unique --x-initial unique -O3 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-top test-top-quick top-tb pictures perf
test: test-top

pictures: $(PICS_STAMP)

$(PICS_STAMP): dv/scripts/gen_pictures.sh
	dv/scripts/gen_pictures.sh $(BUILD)/pics
	touch $@

$(PERF_PICS_STAMP): dv/scripts/gen_pictures.sh
	dv/scripts/gen_pictures.sh $(BUILD)/pics perf
	touch $@

top-tb: $(TOP_TB_BIN)

$(TOP_TB_BIN): dv/tb/tb_top.cpp $(wildcard dv/tb/*.h) $(TOP_MODEL_LIB) $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(TOP_TB_DIR)
	$(VERILATOR) $(TOP_TB_FLAGS) --top-module tpz_top -Mdir $(TOP_TB_DIR)/obj \
		-o tpz_top_tb $(TOP_TB_RTL_F) \
		-CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb -I$(TOP_MODEL_INC)" \
		-LDFLAGS "$(abspath $(TOP_MODEL_LIB))" \
		$(CURDIR)/dv/tb/tb_top.cpp

test-top: $(TOP_MODEL_LIB) $(TOP_TB_BIN) $(PICS_STAMP)
	python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(TOP_TB_DIR)/logs \
		--jobs $(TEST_JOBS) dv/tests/top_tests.txt

# Short subset for mutant runs
test-top-quick: $(TOP_MODEL_LIB) $(TOP_TB_BIN) $(PICS_STAMP)
	python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(TOP_TB_DIR)/logs-quick \
		--jobs $(TEST_JOBS) dv/tests/top_quick_tests.txt

# Whole 1080p and 2160p pictures against the 3,000-cycle target. They take far longer than the
# test list, so they stay out of test and CI.
perf: $(TOP_MODEL_LIB) $(TOP_TB_BIN) $(PICS_STAMP) $(PERF_PICS_STAMP)
	python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(TOP_TB_DIR)/logs-perf \
		--jobs $(TEST_JOBS) --set perf dv/tests/top_tests.txt
