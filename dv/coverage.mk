# coverage: line and branch coverage of the RTL over every Verilator testbench
# and harness test, built and run in their own folder

COVERAGE_OUT ?= $(OUT)/coverage
COVERAGE_JOBS ?= 3
# The counters placed in functions count as side effects where a function is
# called in a case item, which is harmless, so that warning is off.
COVERAGE_FLAGS ?= --coverage-line -Wno-SIDEEFFECT
VERILATOR_COVERAGE ?= verilator_coverage

coverage_dir = $(abspath $(COVERAGE_OUT))
COVERAGE_IDS = $(filter %.verilator,$(TEST_IDS))

.PHONY: coverage

# A failing test still leaves its data, so the figures are written first and
# the target fails after them.
coverage:
	@[ -n "$(strip $(COVERAGE_IDS))" ] || { echo "FAIL coverage: no Verilator test selected"; exit 1; }
	@rm -rf $(coverage_dir)/data $(coverage_dir)/annotated $(coverage_dir)/test
	@mkdir -p $(coverage_dir)/data
	@env -u MAKEFLAGS -u MAKELEVEL $(MAKE) test \
	  OUT=$(coverage_dir) JOBS=$(COVERAGE_JOBS) ONLY='$(COVERAGE_IDS)' \
	  VERILATOR_EXTRA='$(COVERAGE_FLAGS)' COVERAGE_DIR=$(coverage_dir)/data \
	  > $(coverage_dir)/tests.log 2>&1 || true
	@tail -n 1 $(coverage_dir)/tests.log
	@$(VERILATOR_COVERAGE) --write $(coverage_dir)/merged.dat $(coverage_dir)/data/*.dat
	@$(PYTHON) dv/coverage_summary.py $(coverage_dir)/merged.dat $(coverage_dir) \
	  $(coverage_dir)/tests.log
	@$(VERILATOR_COVERAGE) --annotate $(coverage_dir)/annotated --annotate-min 1 \
	  --write-info $(coverage_dir)/rtl.info $(coverage_dir)/rtl.dat > /dev/null
	@echo "annotated sources: $(coverage_dir)/annotated"
	@tail -n 1 $(coverage_dir)/tests.log | grep -q ', 0 failed$$'
