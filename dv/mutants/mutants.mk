# Mutant campaign

MUTANT_BUILD ?= small
MUTANT_PARALLEL ?= 4

.PHONY: mutants

# Run every drawn row against its unit bench, failing on any row neither killed nor waived
mutants:
	@MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_PARALLEL=$(MUTANT_PARALLEL) VJOBS=$(VJOBS) \
	  MUTANT_OUT=$(abspath $(OUT))/mutants python3 dv/mutants/run.py

# Units whose whole share of the table is killed or waived; their rows run in CI
MUTANT_CI_UNITS ?= admit,bufmgr,qmgr,sched,egress,csr

.PHONY: mutants-ci
mutants-ci:
	@MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_PARALLEL=$(MUTANT_PARALLEL) VJOBS=$(VJOBS) \
	  MUTANT_OUT=$(abspath $(OUT))/mutants python3 dv/mutants/run.py $(MUTANT_CI_UNITS)
