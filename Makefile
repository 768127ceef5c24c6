# Raasay-PF build entry points

SHELL := /bin/bash
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

RTL_LIST := rtl/rpf.f
SIM_LIST := rtl/rpf_sim.f
RESULTS_DIR ?= build/test
CLEAN_DIRS := $(RESULTS_DIR)

# Files named in the synthesis list, as paths from the top folder
RTL_FILES := $(addprefix rtl/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*-/d' $(RTL_LIST)))

# BUILD JOBS AND COMPILER CACHE
# The model builds take their job count from the machine's cores, but no more than its free memory
# holds at 3 GiB a job, the peak of a unit testbench build. Every Verilated build goes through the
# compiler cache when it is installed. A planted-fault copy hits it for the simulator's run-time
# library only: the design is flattened into one class whose header every model file includes, so
# one changed line of RTL changes them all.
JOBS ?= $(shell awk -v cores="$$(nproc)" '/^MemAvailable:/ { n = int($$2 / 1048576 / 3); \
  print (n < 1 ? 1 : (n > cores ? cores : n)) }' /proc/meminfo)
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

# Modules that nothing in the simulation list instantiates
LINT_TOPS ?= $(strip $(shell slang -F $(SIM_LIST) 2>/dev/null | sed -n '/^Top level design units:/,/^$$/p' | sed -e '1d' -e '/^$$/d'))

# UNIT TESTS
TESTS :=
-include $(wildcard dv/*/test.mk)

# TOOL RECIPES
include tools/tools.mk

# COVERAGE
include dv/cov/coverage.mk

.PHONY: help lint test elab model clean FORCE

help:
	@echo "make lint    Verilator -Wall, slang and Verible on each top in LINT_TOPS ($(LINT_TOPS))"
	@echo "make test    every unit and top-level test in TESTS, then a pass and fail count"
	@echo "make elab    synthesis reads each top and refuses latches, loops, undriven and multiply driven nets"
	@echo "make model   protocol models (dv/model/model.mk), outside CI"
	@echo "make mutants planted faults of dv/mutants/mutants.tsv for the units in MUTANT_UNITS"
	@echo "make formal  proofs of dv/formal at small sizes, and their concurrent twins in simulation"
	@echo "make coverage line, branch and cover-point coverage of the counts that make test wrote"
	@echo "make clean   remove the folders in CLEAN_DIRS ($(CLEAN_DIRS))"
	@echo "Tests: $(TESTS)"
	@echo "More targets, with the tools that run them: tools/README.rst"

# LINT
LINT_STEPS := $(foreach top,$(LINT_TOPS),lint-verilator-$(top) lint-slang-$(top)) lint-verible

lint: $(LINT_STEPS)
	@test -n "$(strip $(LINT_TOPS))" || { echo "lint: no top module found in $(SIM_LIST)"; exit 1; }
	@echo "lint: clean on $(LINT_TOPS)"

lint-verilator-%: FORCE
	verilator --lint-only -Wall -F $(SIM_LIST) --top-module $*

lint-slang-%: FORCE
	slang -q -Werror -F $(SIM_LIST) --top $*

lint-verible: FORCE
	verible-verilog-lint --rules_config .rules.verible_lint $(RTL_FILES)

# TESTS
# Every test runs in its own make, so one failure does not hide the others.
TEST_STATUS := $(addprefix $(RESULTS_DIR)/,$(addsuffix .status,$(TESTS)))

$(RESULTS_DIR)/%.status: FORCE
	@mkdir -p $(@D)
	@rm -f $(COV_DATA)/$*.*
	@if $(MAKE) --no-print-directory $* > $(RESULTS_DIR)/$*.log 2>&1; then \
	  echo pass > $@; echo "PASS $*"; \
	else \
	  echo fail > $@; echo "FAIL $* (log in $(RESULTS_DIR)/$*.log)"; tail -n 20 $(RESULTS_DIR)/$*.log; \
	fi

test: $(TEST_STATUS)
	@test -n "$(strip $(TESTS))" || { echo "test: TESTS is empty"; echo "0 passed, 1 failed"; exit 1; }
	@passed=0; failed=0; \
	for status in $(TEST_STATUS); do \
	  if [ "$$(cat $$status)" = pass ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# PLANTED FAULTS
include dv/mutants/mutants.mk

# FORMAL PROOFS
include dv/formal/formal.mk

# PROTOCOL MODEL
# The included file defines the model target itself.
ifneq ($(wildcard dv/model/model.mk),)
include dv/model/model.mk
else
model:
	@echo "model: dv/model/model.mk is not present"; exit 1
endif

clean:
	rm -rf $(CLEAN_DIRS)

FORCE:
