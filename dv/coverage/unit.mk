# -----------------------------------------------------------------------------
# unit.mk
# Line, branch and cover point coverage of make test
# -----------------------------------------------------------------------------

VERILATOR_COVERAGE ?= verilator_coverage

COV_BUILD    := $(BUILD)/coverage
COV_DATA     := $(COV_BUILD)/data
COV_MINIMUM  := 90
COV_OPTIONS  := --coverage-line --coverage-user $(CURDIR)/dv/coverage/pav_cov_file.cpp
COV_SECTIONS := Exclusions "Lines and branches" "Cover points" "Largest uncovered regions"

.PHONY: coverage

# Tests that coverage runs again, by default those of make test that build RTL
COV_TESTS ?= $(filter-out test-model%,$(UNIT_TESTS))

# Each test target runs in a folder of its own under COV_BUILD/run, which
# links to the sources, because every run writes coverage.dat in the folder
# that make runs in. The targets can then run in parallel, and the keeper in
# pav_cov_file.cpp moves each database into COV_DATA under a name of its own.
coverage:
	rm -rf $(COV_BUILD)/run $(COV_BUILD)/annotated $(COV_DATA) coverage.dat
	mkdir -p $(COV_DATA)
	$(MAKE) --no-print-directory $(addprefix coverage-run-,$(COV_TESTS))
	@ls $(COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no database"; exit 1; }
	@for file in $(COV_DATA)/*.dat; do [ -s $$file ] || { echo "FAIL coverage: empty $$file"; exit 1; }; done
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log
	python3 dv/coverage/pav_cov_report.py --exclude dv/coverage/exclusions.tsv \
	  --minimum $(COV_MINIMUM) $(COV_BUILD)/merged.dat > $(COV_BUILD)/report.txt; \
	  status=$$?; cat $(COV_BUILD)/report.txt; \
	  for section in $(COV_SECTIONS); do grep -qx "$$section" $(COV_BUILD)/report.txt || \
	    { echo "FAIL coverage: report has no section $$section"; exit 1; }; done; \
	  exit $$status

coverage-run-%:
	mkdir -p $(COV_BUILD)/run/$*
	for entry in $(filter-out $(BUILD),$(wildcard *)); do ln -sfn $(CURDIR)/$$entry $(COV_BUILD)/run/$*/$$entry; done
	PAV_COVERAGE_DIR=$(abspath $(COV_DATA)) $(MAKE) --no-print-directory -C $(COV_BUILD)/run/$* \
	  CCACHE_DIR=$(abspath $(BUILD))/ccache VFLAGS_TB="$(VFLAGS_TB) $(COV_OPTIONS)" $*
