# Build and run rules shared by the unit testbenches that check against the model

UNIT_TB_COMMON := $(wildcard dv/units/common/*.sv dv/units/common/*.h)

# RTL of unit $(1) with its bound checkers, where they exist
unit_tb_rtl = rtl/pkg/tpz_pkg.sv $(wildcard rtl/if/*.sv) $(wildcard rtl/mem/*.sv) -f rtl/$(1)/$(1).f \
	$(wildcard rtl/chk/tpz_$(1)_chk.sv rtl/chk/tpz_$(1)_bind.sv)

unit_tb_deps = $(wildcard dv/model/*.h rtl/pkg/*.sv rtl/if/*.sv rtl/mem/*.sv rtl/$(1)/*) \
	$(wildcard rtl/chk/tpz_$(1)_chk.sv rtl/chk/tpz_$(1)_bind.sv) $(UNIT_TB_COMMON)

# Verilator's run-once code (constructors, initial values) is compiled at -O0, because -O2 costs
# minutes there on the larger units. The per-cycle code and the testbench keep -O2.
UNIT_TB_OPT := -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# Verilator joins its C++ files into one file per build job unless told otherwise. Separate
# files keep every core busy to the end of a build and let ccache reuse all but the files that
# a one-line RTL change touches.
VERILATOR_GROUPS := --output-groups 0

# $(call unit_tb_build,top,folder,jobs,model library,SV files,C++ files)
define unit_tb_build
@mkdir -p $(2)
$(VERILATOR) --cc --exe --build -j $(3) --assert -Wno-fatal \
	--x-assign unique --x-initial unique -O3 $(UNIT_TB_OPT) $(VERILATOR_GROUPS) \
	--top-module $(1) -Mdir $(2)/obj -o $(1) \
	$(5) dv/units/common/tpz_cfg_loader.sv \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/units/common" \
	-LDFLAGS "$(abspath $(4))" \
	$(addprefix $(CURDIR)/,$(6))
endef

# One process per test, so a hang or crash costs only its own test
# $(call unit_tb_run,folder,jobs,test list)
define unit_tb_run
python3 dv/scripts/run_tests.py --build $(BUILD) --logs $(1)/logs \
	--jobs $(2) --timeout 300 $(TEST_FLAGS) $(3)
endef

# Variables and rules of the unit testbench of tpz_$(1), with variables named $(2)_TB_*
define unit_tb_rules
$(2)_TB_DIR := $$(BUILD)/$(1)_tb
$(2)_TB_BIN := $$($(2)_TB_DIR)/obj/tpz_$(1)_tb
$(2)_TB_JOBS ?= 2
$(2)_TB_MODEL_LIB ?= $$(BUILD)/model/libtpzmodel.a
$(2)_TB_RTL_F ?= $$(call unit_tb_rtl,$(1))

.PHONY: test-$(1) $(1)-tb
test: test-$(1)

$(1)-tb: $$($(2)_TB_BIN)

$$($(2)_TB_BIN): dv/units/$(1)/tb_$(1).cpp dv/units/$(1)/tpz_$(1)_tb.sv $$($(2)_TB_MODEL_LIB) $$(call unit_tb_deps,$(1))
	@test -s rtl/$(1)/$(1).f || { echo "rtl/$(1)/$(1).f is empty"; exit 1; }
	$$(call unit_tb_build,tpz_$(1)_tb,$$($(2)_TB_DIR),$$($(2)_TB_JOBS),$$($(2)_TB_MODEL_LIB),$$($(2)_TB_RTL_F) dv/units/$(1)/tpz_$(1)_tb.sv,dv/units/$(1)/tb_$(1).cpp)

test-$(1): $$($(2)_TB_BIN)
	$$(call unit_tb_run,$$($(2)_TB_DIR),$$($(2)_TB_JOBS),dv/tests/$(1)_tests.txt)
endef
