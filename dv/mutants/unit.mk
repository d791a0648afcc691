# -----------------------------------------------------------------------------
# unit.mk
# Mutant runs of every row of the table
# -----------------------------------------------------------------------------

MUTANT_IDS := $(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/table.tsv)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-row-,$(MUTANT_IDS))

# Every row runs and records its outcome, then the count fails for any row
# that failed or did not run
mutants: $(addprefix mutant-row-,$(MUTANT_IDS))
	@bash dv/mutants/count.sh $(MUTANT_IDS)

$(addprefix mutant-row-,$(MUTANT_IDS)): mutant-row-%:
	@bash dv/mutants/run.sh $* || true

# One row alone, which fails with it
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@bash dv/mutants/run.sh $*

# A row runs after its test has passed on the design as it is, which also
# leaves that build in the compiler cache for the copy
MUTANT_TESTS := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$8 }' dv/mutants/table.tsv)
$(foreach pair,$(MUTANT_TESTS),$(eval mutant-$(subst :,: ,$(pair))))
$(foreach pair,$(MUTANT_TESTS),$(eval mutant-row-$(subst :,: ,$(pair))))

# A further test of a row (further.tsv) passes on the design first as well
MUTANT_FURTHER := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$2 }' dv/mutants/further.tsv)
$(foreach pair,$(MUTANT_FURTHER),$(eval mutant-$(subst :,: ,$(pair))))
$(foreach pair,$(MUTANT_FURTHER),$(eval mutant-row-$(subst :,: ,$(pair))))
