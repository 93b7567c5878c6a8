# Line, branch and cover-point coverage of the RTL over the top-level test list

COV_DIR := $(BUILD)/coverage
COV_BIN := $(COV_DIR)/top/obj/tpz_top_tb
COV_LIST := $(COV_DIR)/top_tests.txt
COV_MIN ?= 90
VERILATOR_COV ?= verilator_coverage
COV_MODEL_LIB := $(BUILD)/model/libtpzmodel.a
COV_PICS := $(BUILD)/pics/.stamp
COV_TB_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal \
	--x-assign unique --x-initial unique --coverage-line --coverage-user \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: coverage coverage-tb
coverage-tb: $(COV_BIN)

$(COV_BIN): dv/tb/tb_top.cpp $(wildcard dv/tb/*.h) $(COV_MODEL_LIB) $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv)
	@mkdir -p $(COV_DIR)/top/obj
	$(VERILATOR) $(COV_TB_FLAGS) --top-module tpz_top -Mdir $(COV_DIR)/top/obj \
		-o tpz_top_tb $(TOP_TB_RTL_F) \
		-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(TOP_MODEL_INC)" \
		-LDFLAGS "$(abspath $(COV_MODEL_LIB))" \
		$(CURDIR)/dv/tb/tb_top.cpp

# Every test writes its own data file, named after the test, so parallel runs do not collide
$(COV_LIST): dv/tests/top_tests.txt
	@mkdir -p $(COV_DIR)/top/obj
	awk -F' : ' '/^[^#]/ && NF > 1 { split($$1, words, " "); \
		print $$0 " +verilator+coverage+file+{build}/data/" words[1] ".dat"; next } { print }' $< > $@

coverage: $(COV_BIN) $(COV_LIST) $(COV_PICS)
	rm -rf $(COV_DIR)/data
	mkdir -p $(COV_DIR)/data
	ln -sfn $(abspath $(BUILD))/pics $(COV_DIR)/pics
	python3 dv/scripts/run_tests.py --build $(COV_DIR) --logs $(COV_DIR)/logs \
		--jobs $(TEST_JOBS) $(COV_LIST)
	python3 dv/scripts/coverage_report.py --data $(COV_DIR)/data --merged $(COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --minimum $(COV_MIN) --tool $(VERILATOR_COV)
