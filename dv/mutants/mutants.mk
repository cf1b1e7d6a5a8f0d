.PHONY: mutants

MUTANT_JOBS ?= $(JOBS)

# MUTANT_ROWS picks units or row ids instead of the units in units.txt
MUTANT_ROWS ?=

# the rows and the equivalence proofs of their waived rows
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) python3 dv/mutants/run.py $(MUTANT_ROWS)

# the proofs alone, gate being a copy of rtl/ with the row applied
.PHONY: mutants-eqy

mutants-eqy:
	python3 dv/mutants/eqy/prove.py --work $(BUILD)/mutants-eqy --jobs $(JOBS) \
	  $(filter M%,$(MUTANT_ROWS))
