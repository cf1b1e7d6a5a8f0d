.PHONY: mutants

MUTANT_JOBS ?= $(JOBS)

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) python3 dv/mutants/run.py

# rows waived as equivalent are proved here, gate being a copy of rtl/ with the row applied
.PHONY: mutants-eqy

mutants-eqy:
	python3 dv/mutants/eqy/prove.py --work $(BUILD)/mutants-eqy
