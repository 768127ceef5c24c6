# Planted faults: dv/mutants/mutants.tsv, drawn by dv/mutants/draw.py

# Units whose rows are all caught, waived or proved equivalent; their rows run in CI. A survivor
# listed in proved.tsv is proved again in the same run by its script in dv/mutants/equiv, beside
# the tests. run.py starts a job only when the peaks that dv/mutants/budget.tsv gives for the jobs
# running fit in MUTANT_MEMORY GiB, by default the memory the machine has free less a reserve.
# A test that make test passed after the last change to the tree stands for its unchanged copy.
MUTANT_UNITS ?= rtl/common rtl/lb rtl/dir rtl/xbar rtl/regs rtl/trk rtl/fab rtl/fence rtl/atm rtl/ras \
  rtl/snp rtl/rcl
MUTANT_JOBS ?= $(JOBS)
MUTANT_MEMORY ?=
MUTANT_FLAGS = --jobs $(MUTANT_JOBS) $(if $(MUTANT_MEMORY),--memory $(MUTANT_MEMORY))

.PHONY: mutants mutants-all mutants-equiv mutants-proved

mutants:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --base-from $(RESULTS_DIR) --units $(MUTANT_UNITS)

mutants-all:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --base-from $(RESULTS_DIR)

# Equivalence proofs of surviving rows, outside CI
mutants-equiv:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --equiv

# The proofs behind the rows of proved.tsv alone
mutants-proved:
	python3 dv/mutants/run.py $(MUTANT_FLAGS) --equiv --proved --units $(MUTANT_UNITS)
