# -----------------------------------------------------------------------------
# unit.mk
# Mutant runs of the units whose tests pass
# -----------------------------------------------------------------------------

MUTANT_UNITS := ctrl axi ime mc md wcache fme ec intra dbk tq rc
MUTANT_IDS   := $(shell awk -F'\t' 'NR > 1 && index(" $(MUTANT_UNITS) ", " " $$2 " ") { print $$1 }' \
                  dv/mutants/table.tsv)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@echo "PASS mutants ($(words $(MUTANT_IDS)) rows)"

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@bash dv/mutants/run.sh $*

# A row runs after its test has passed on the design as it is, which also
# leaves that build in the compiler cache for the copy
MUTANT_TESTS := $(shell awk -F'\t' 'NR > 1 && index(" $(MUTANT_UNITS) ", " " $$2 " ") \
                  { print "mutant-" $$1 ":" $$8 }' dv/mutants/table.tsv)
$(foreach pair,$(MUTANT_TESTS),$(eval $(subst :,: ,$(pair))))

# A further test of a row (further.tsv) passes on the design first as well
MUTANT_FURTHER := $(shell awk -F'\t' 'NR > 1 { print "mutant-" $$1 ":" $$2 }' dv/mutants/further.tsv)
$(foreach pair,$(MUTANT_FURTHER),$(eval $(subst :,: ,$(pair))))

