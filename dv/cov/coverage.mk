# LINE AND BRANCH COVERAGE
# The unit and top-level builds of make test carry the coverage options, and each run writes
# its counts to COV_DATA. make coverage merges them and fails on missing or stale data.
# Branch points on conditional operators keep the simulator from splitting some vectors that
# it splits without coverage, and it then reports them as circular (UNOPTFLAT) although lint
# finds no loop. The warning is waived for the counted builds alone.
COV_VFLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
COV_DIR := build/cov
COV_DATA := $(COV_DIR)/data
COV_MIN := 90
CLEAN_DIRS += $(COV_DIR)

# Run option naming the counts file of one run. The simulator does not create the folder.
cov_file = +verilator+coverage+file+$(COV_DATA)/$(1).dat
$(shell mkdir -p $(COV_DATA))

# Test targets whose builds are counted, each with at least one file of counts
COV_TESTS := $(filter test-common-% test-dir-slice test-fabric-port test-fence-engine test-line-buffer \
	test-ras test-recall-engine test-regs test-req-tracker test-slice-xbar test-snoop-engine \
	test-atm-unit test-atm-fpu test-top,$(TESTS))
# Testbenches whose own cover points count. Their lines and branches do not.
COV_BENCH_POINTS := $(if $(filter test-atm-fpu,$(TESTS)),dv/atm_fpu/tb_atm_fpu.sv)

.PHONY: coverage

coverage:
	@python3 dv/cov/coverage.py --rtl-list $(RTL_LIST) --data $(COV_DATA) --out $(COV_DIR) \
	  --tests "$(COV_TESTS)" --top-runs "$(TOP_RUNS)" --min $(COV_MIN) \
	  --exclusions dv/cov/exclusions.tsv --waivers dv/cov/cover_waivers.tsv \
	  --bench-points "$(COV_BENCH_POINTS)"
