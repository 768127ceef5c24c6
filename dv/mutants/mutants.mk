# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose rows are all caught or waived; their rows run in CI. The snoop engine (M13
# survives) and the recall engine (M24, M26 and M27 survive) wait for their equivalence proofs,
# whose eqy scripts are in dv/mutants/equiv and run with mutants-equiv. M24 is equivalent on
# reachable states by the reasoning in the README's known issues, which no tool has proved.
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/xbar rtl/regs rtl/trk rtl/fab rtl/fence rtl/atm rtl/ras
MUTANT_JOBS ?= 4

.PHONY: mutants mutants-all mutants-equiv

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Equivalence proofs of surviving rows, outside CI
mutants-equiv:
	python3 dv/mutants/run.py --jobs 1 --equiv
