TESTS += test-atm-unit

# Testbench build only. The shared packages hold parameters for other units,
# the model keeps its state in blocking assignments inside clocked processes, and
# its counters start from their declared values.
ATM_UNIT_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-PROCASSINIT

ATM_UNIT_DIR := build/atm_unit
ATM_UNIT_SEEDS := 1 2 3 8 13
ATM_UNIT_SRCS := -F rtl/rpf_sim.f dv/atm_unit/tb_atm_unit.sv dv/atm_unit/fp_model.cpp

.PHONY: test-atm-unit
test-atm-unit:
	@mkdir -p $(ATM_UNIT_DIR)
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) $(ATM_UNIT_WAIVERS) -O1 -j 2 \
		--x-initial unique --x-assign unique \
		--top-module tb_atm_unit -Mdir $(ATM_UNIT_DIR)/obj -o atm_unit_tb \
		$(ATM_UNIT_SRCS) > $(ATM_UNIT_DIR)/build.log 2>&1 \
		|| (cat $(ATM_UNIT_DIR)/build.log; exit 1)
	@for seed in $(ATM_UNIT_SEEDS); do \
		$(ATM_UNIT_DIR)/obj/atm_unit_tb +seed=$$seed +verilator+rand+reset+2 \
			+verilator+seed+$$seed $(call cov_file,$@.$$seed) \
			> $(ATM_UNIT_DIR)/seed$$seed.log 2>&1 \
			|| { tail -30 $(ATM_UNIT_DIR)/seed$$seed.log; \
			     echo "test-atm-unit: seed $$seed failed"; exit 1; }; \
		grep -E "^(results|float results|earliest|rate|line checks|atomic unit test)" $(ATM_UNIT_DIR)/seed$$seed.log; \
	done
