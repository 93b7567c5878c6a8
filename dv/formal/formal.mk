# SymbiYosys proofs, one per .sby file in syn/formal

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_NAMES := $(patsubst syn/formal/%.sby,%,$(wildcard syn/formal/*.sby))

.PHONY: formal

# Every proof runs even when one fails, and the count line covers them all
formal:
	@test -n "$(FORMAL_NAMES)" || { echo "FAIL: no proof in syn/formal"; echo "0 passed, 1 failed"; exit 1; }
	@passed=0; failed=0; \
	for proof in $(FORMAL_NAMES); do \
	  if $(MAKE) --no-print-directory $(FORMAL_DIR)/$$proof.pass; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "FAIL $$proof, log $(FORMAL_DIR)/$$proof.log"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# sby exits with zero only on PASS, so a failed, undecided or crashed proof fails here
$(FORMAL_DIR)/%.pass: syn/formal/%.sby $(wildcard dv/formal/*.sv) $(wildcard rtl/*/*.sv)
	@mkdir -p $(FORMAL_DIR)
	@rm -f $@
	@start=$$(date +%s); \
	cd syn/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(abspath $(FORMAL_DIR))/$* $*.sby \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1 \
	  || { grep -E 'summary|DONE' $(abspath $(FORMAL_DIR))/$*.log; exit 1; }; \
	echo "PASS $* ($$(( $$(date +%s) - start )) s)"
	@touch $@
