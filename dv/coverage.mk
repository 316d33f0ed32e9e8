# line and branch coverage of rtl/ over the Verilator runs

COVERAGE ?= 0
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= 3
# The counters placed in functions count as side effects where a function is
# called in a case item, which is harmless, so that warning is off.
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-SIDEEFFECT
VERILATOR_COVERAGE ?= verilator_coverage
# cover-point bins, and which of them the run must hit (ci or full)
COVER_BINS ?= dv/cover_points.list
COVER_SCOPE ?= ci

# OUT comes from the command line here, as the includer sets its default later
COVERAGE_RESULT := $(or $(OUT),build)/coverage.result
COVERAGE_RESULTS := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_RESULT))
COVERAGE_OUT ?= $(or $(OUT),build)/coverage

coverage_dir = $(abspath $(OUT))/coverage
coverage_ids = $(filter %.verilator,$(TEST_IDS))
coverage_test_results = $(filter %.verilator.result,$(TEST_RESULTS))
coverage_harnesses = $(filter %.verilator.stamp,$(HARNESSES))

# With COVERAGE=1 the Verilator runs and harness builds take the option, and
# the simulator's builds and runs stay as they are. The mark is touched as
# make starts, so data older than it, left by an earlier run, is refused.
ifeq ($(COVERAGE),1)
coverage_mark := $(or $(OUT),build)/coverage/start
$(shell mkdir -p $(dir $(coverage_mark))data && touch $(coverage_mark))
%.verilator.result: export VERILATOR_EXTRA = $(COVERAGE_FLAGS)
%.verilator.result: export COVERAGE_DIR = $(coverage_dir)/data
%.verilator.stamp: export VERILATOR_EXTRA = $(COVERAGE_FLAGS)
endif

.PHONY: coverage

# The prerequisites name lists that the includer defines after this file.
.SECONDEXPANSION:

# The record merges the data of the selected Verilator runs. Data missing or
# left from an earlier run, a tool failure or a line of the data not
# understood fails it, as do figures below the minimum.
$(COVERAGE_RESULT): $$(coverage_harnesses) $$(coverage_test_results) FORCE
	@mkdir -p $(@D)
	@if $(PYTHON) dv/coverage_summary.py --min $(COVERAGE_MIN) --tool $(VERILATOR_COVERAGE) \
	  --since $(coverage_dir)/start --bins $(COVER_BINS) --scope $(COVER_SCOPE) \
	  $(coverage_dir) $(coverage_dir)/data $(coverage_ids) \
	  > $(basename $@).log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	  echo "$$verdict coverage ($$(tail -n 1 $(basename $@).log), see $(basename $@).log)" > $@

# A developer's run of every Verilator test with coverage, apart from other
# results. The figures come first, then the records of the tests.
coverage:
	@mkdir -p $(COVERAGE_OUT)
	@env -u MAKEFLAGS -u MAKELEVEL $(MAKE) $(COVERAGE_OUT)/coverage.result \
	  OUT=$(COVERAGE_OUT) JOBS=$(COVERAGE_JOBS) ONLY='$(coverage_ids)' COVERAGE=1 COVER_SCOPE=full \
	  TEST_LIST=$(TEST_LIST)
	@cat $(COVERAGE_OUT)/coverage/summary.txt 2>/dev/null || cat $(COVERAGE_OUT)/coverage.log
	@echo "annotated sources: $(abspath $(COVERAGE_OUT))/coverage/annotated"
	$(call summary,$(addprefix $(COVERAGE_OUT)/test/,$(addsuffix .result,$(coverage_ids))) \
	  $(COVERAGE_OUT)/coverage.result)
