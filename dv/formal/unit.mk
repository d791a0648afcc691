# -----------------------------------------------------------------------------
# unit.mk
# Proofs of FIFO, read routing, job queues, clock gate and mutant equivalence
# -----------------------------------------------------------------------------

FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal formal-%

# Every proof runs, then the target fails if any one did not pass
formal:
	@command -v sby > /dev/null || { echo "FAIL formal: sby missing"; exit 1; }
	python3 dv/formal/pav_formal_run.py dv/formal $(FORMAL_BUILD)

formal-%:
	@command -v sby > /dev/null || { echo "FAIL formal: sby missing"; exit 1; }
	python3 dv/formal/pav_formal_run.py dv/formal $(FORMAL_BUILD) --only $*

.PHONY: prove-m30 prove-m47

# Mutant M30 against the record path, unbounded by k-induction
prove-m30:
	bash dv/formal/prove_m30.sh

# Mutant M47 against the CABAC interval and resolution stages, unbounded by
# k-induction
prove-m47:
	bash dv/formal/prove_m47.sh
