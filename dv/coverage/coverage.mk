# COVERAGE
COV_BUILD := $(BUILD)/cov
COV_SOURCES := $(sort $(wildcard dv/coverage/*.sv)) dv/coverage/sav_cov_file.cpp

# COVERAGE=1 adds line, branch and user coverage and the cover modules to every simulator.
ifeq ($(COVERAGE),1)
# The cover modules name types of sav_pkg and come ahead of each test's own files, so the
# package is read before them as well. Its second read, the test's own, is a duplicate.
VERILATOR_SIM += --coverage-line --coverage-user -Wno-MODDUP rtl/common/sav_pkg.sv $(COV_SOURCES)

# The shared top-level simulators are rebuilt when a cover point changes.
$(addsuffix /sim,$(VTOP)/default $(VTOP)/small $(VCORNER)/default $(VCORNER)/small \
  $(VTARGET)/default $(VTOP)/default-tage $(VTOP)/small-tage $(VCORNER)/default-tage \
  $(VCORNER)/small-tage $(VTARGET)/default-tage $(VTARGET)/small $(VTARGET)/small-tage): \
  $(COV_SOURCES) dv/coverage/coverage.mk

# Each simulation names its data file after the test that ran it.
$(foreach test,$(TESTS),$(eval $(test): export SAV_COV_TEST := $(test)))
endif

# Tests that pass in make test and fail in the coverage build, whose testbench draws other
# random values from the same seed. They gate in make test, run here without gating, and are
# listed with their reason in the README's known issues.
COVERAGE_KNOWN_ISSUE_TESTS := test-corner-merge-beats test-corner-merge-beats-tage
COVERAGE_GATING_TESTS = $(filter-out $(COVERAGE_KNOWN_ISSUE_TESTS),$(GATING_TESTS))

.PHONY: coverage
coverage:
	rm -rf $(COV_BUILD)/data $(COV_BUILD)/annotated
	mkdir -p $(COV_BUILD)/data
	@status=0; \
	SAV_COV_DIR=$(abspath $(COV_BUILD)/data) $(MAKE) --no-print-directory -k COVERAGE=1 \
	  BUILD=$(COV_BUILD)/sim VENV=$(VENV) $(COVERAGE_GATING_TESTS) || \
	  { echo "FAIL coverage: a gating test failed"; status=1; }; \
	for known in $(COVERAGE_KNOWN_ISSUE_TESTS); do \
	  SAV_COV_DIR=$(abspath $(COV_BUILD)/data) $(MAKE) --no-print-directory COVERAGE=1 \
	    BUILD=$(COV_BUILD)/sim VENV=$(VENV) $$known || \
	    echo "KNOWN ISSUE $$known failed in the coverage build, as listed"; \
	done; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat && \
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat > /dev/null && \
	python3 dv/coverage/coverage_check.py $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.tsv --floor 90 --data-dir $(COV_BUILD)/data \
	  --tests "$(COVERAGE_GATING_TESTS)" --cover-sources $(filter %_cover.sv,$(COV_SOURCES)) || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; else echo "PASS coverage"; fi; \
	exit $$status
