# Line, branch and cover-point coverage of the RTL over the top-level test list

COV_MIN ?= 90
VERILATOR_COV ?= verilator_coverage

.PHONY: coverage coverage-tb

# The data comes from the COVERAGE=1 run of test-top, so a make call that also runs test with
# COVERAGE=1 runs the list once for both
ifeq ($(COVERAGE),1)
coverage-tb: top-tb

coverage: test-top
	python3 dv/scripts/coverage_report.py --data $(TOP_COV_DATA) --merged $(TOP_RUN_BUILD)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --minimum $(COV_MIN) --tool $(VERILATOR_COV)
else
coverage-tb coverage:
	$(MAKE) COVERAGE=1 $@
endif
