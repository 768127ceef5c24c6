# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose rows are all caught or waived; their rows run in CI. The snoop engine (M03 runs
# past the wall limit, M13 survives) and the recall engine (M24, M26 and M27 survive) wait for
# new tests or equivalence proofs.
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/xbar rtl/regs rtl/trk rtl/fab rtl/fence rtl/ras
MUTANT_JOBS ?= 4

.PHONY: mutants mutants-all

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)
