# Mutant campaign

MUTANT_BUILD ?= small
MUTANT_PARALLEL ?= 4

.PHONY: mutants mutants-ci mutant-eqy

# Run every drawn row against its unit bench and rerun the proof of each waived row, failing on
# any row neither killed nor waived
mutants:
	@MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_PARALLEL=$(MUTANT_PARALLEL) VJOBS=$(VJOBS) \
	  MUTANT_OUT=$(abspath $(OUT))/mutants python3 dv/mutants/run.py

# Units whose whole share of the table is killed or waived; their rows run in CI until the
# reorder rows are settled and CI runs the whole table
MUTANT_CI_UNITS ?= admit,bufmgr,qmgr,sched,egress,csr,ingress

mutants-ci:
	@MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_PARALLEL=$(MUTANT_PARALLEL) VJOBS=$(VJOBS) \
	  MUTANT_OUT=$(abspath $(OUT))/mutants python3 dv/mutants/run.py $(MUTANT_CI_UNITS)

# Prove one row equivalent with eqy, for example make mutant-eqy ID=8
mutant-eqy:
	@[ -n "$(ID)" ] || { echo "mutant-eqy: name a row with ID=<id>"; exit 1; }
	@MUTANT_BUILD=$(MUTANT_BUILD) VJOBS=$(VJOBS) MUTANT_OUT=$(abspath $(OUT))/mutants \
	  python3 dv/mutants/run.py --eqy $(ID)
