# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose own tests pass; their rows run in CI
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/snp rtl/xbar rtl/regs rtl/trk rtl/fab rtl/rcl
MUTANT_JOBS ?= 4

.PHONY: mutants mutants-all

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)
