# -----------------------------------------------------------------------------
# unit.mk
# Line, branch and cover point coverage of make test
# -----------------------------------------------------------------------------

VERILATOR_COVERAGE ?= verilator_coverage

COV_BUILD    := $(BUILD)/coverage
COV_RUNS     := $(COV_BUILD)/runs
COV_RUN      := $(shell echo $$(date +%Y%m%d-%H%M%S)-$$PPID)
COV_DATA     := $(COV_RUNS)/$(COV_RUN)
COV_MINIMUM  := 90
COV_PLAN     := doc/test_plan.rst
COV_SECTIONS := Exclusions "Lines and branches" "Cover points" "Largest uncovered regions"

# Each make run keeps its databases in a folder of its own, which the first
# test to finish creates, so the report holds this run only
export PAV_COVERAGE_DIR := $(abspath $(COV_DATA))

.PHONY: coverage

# The tests of make test write the databases, then they are merged and read,
# and the folders of earlier runs are removed
coverage: test
	@ls $(COV_DATA)/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no database"; exit 1; }
	find $(COV_RUNS) -mindepth 1 -maxdepth 1 ! -name $(COV_RUN) -exec rm -rf {} +
	@for file in $(COV_DATA)/*.dat; do [ -s $$file ] || { echo "FAIL coverage: empty $$file"; exit 1; }; done
	rm -rf $(COV_BUILD)/annotated
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log
	python3 dv/coverage/pav_cov_report.py --exclude dv/coverage/exclusions.tsv --plan $(COV_PLAN) \
	  --minimum $(COV_MINIMUM) $(COV_BUILD)/merged.dat > $(COV_BUILD)/report.txt; \
	  status=$$?; cat $(COV_BUILD)/report.txt; \
	  for section in $(COV_SECTIONS); do grep -qx "$$section" $(COV_BUILD)/report.txt || \
	    { echo "FAIL coverage: report has no section $$section"; exit 1; }; done; \
	  exit $$status
