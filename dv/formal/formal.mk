# SymbiYosys proofs, one per .sby file in syn/formal

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_SBY := $(wildcard syn/formal/*.sby)
FORMAL_PASS := $(patsubst syn/formal/%.sby,$(FORMAL_DIR)/%.pass,$(FORMAL_SBY))

.PHONY: formal
formal: $(FORMAL_PASS)
	@echo "formal: $(words $(FORMAL_PASS)) proofs passed"

# sby exits with zero only on PASS, so a failed, undecided or crashed proof stops make
$(FORMAL_DIR)/%.pass: syn/formal/%.sby $(wildcard dv/formal/*.sv) $(wildcard rtl/*/*.sv)
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@
	cd syn/formal && timeout 600 $(SBY) -f -d $(abspath $(FORMAL_DIR))/$* $*.sby > $(abspath $(FORMAL_DIR))/$*.log 2>&1 \
		|| { grep -E 'summary|DONE' $(abspath $(FORMAL_DIR))/$*.log; exit 1; }
	@grep -E 'DONE' $(FORMAL_DIR)/$*.log
	touch $@
