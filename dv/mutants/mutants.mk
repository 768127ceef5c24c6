# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose rows are all caught, waived or proved equivalent; their rows run in CI. The recall
# engine stays out while M24 survives. M24 is equivalent on reachable states by the reasoning in
# the README's known issues, which no tool has proved. M26 and M27 are proved by their scripts in
# dv/mutants/equiv, which run with mutants-equiv (about 8 CPU minutes and 4.4 GB each).
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/xbar rtl/regs rtl/trk rtl/fab rtl/fence rtl/atm rtl/ras \
  rtl/snp
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-all mutants-equiv mutants-proved

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Equivalence proofs of surviving rows, outside CI
mutants-equiv:
	python3 dv/mutants/run.py --jobs 1 --equiv

# The proofs behind the rows of proved.tsv in the units CI runs, run again by make formal
mutants-proved:
	python3 dv/mutants/run.py --jobs 2 --equiv --proved --units $(MUTANT_UNITS)
