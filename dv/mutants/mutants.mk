# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose rows are all caught, waived or proved equivalent; their rows run in CI. A survivor
# listed in proved.tsv is proved again in the same run by its script in dv/mutants/equiv, one at a
# time, because each proof takes up to 7 GB.
# M24 is the longest proof: the whole recall engine twice, about 20 minutes of CPU in one
# job and 2.5 GB at its peak. M26 and M27 read the entry table alone.
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/xbar rtl/regs rtl/trk rtl/fab rtl/fence rtl/atm rtl/ras \
  rtl/snp rtl/rcl
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-all mutants-equiv mutants-proved

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Equivalence proofs of surviving rows, outside CI
mutants-equiv:
	python3 dv/mutants/run.py --jobs 1 --equiv

# The proofs behind the rows of proved.tsv alone
mutants-proved:
	python3 dv/mutants/run.py --jobs 1 --equiv --proved --units $(MUTANT_UNITS)
