.PHONY: mutants

MUTANT_JOBS ?= $(JOBS)

# the rows of the units in units.txt, and the equivalence proofs of their waived rows
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) python3 dv/mutants/run.py

# the proofs alone, gate being a copy of rtl/ with the row applied
.PHONY: mutants-eqy

mutants-eqy:
	python3 dv/mutants/eqy/prove.py --work $(BUILD)/mutants-eqy --jobs $(JOBS)
