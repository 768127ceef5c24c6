TESTS += test-atomic-unit

# ATOMIC_UNIT_RTL names the folder holding the rtl/ tree under test.
ATOMIC_UNIT_RTL ?= .
ATOMIC_UNIT_DIR := build/atomic_unit
ATOMIC_UNIT_SEEDS := 1 2 3 7 42
# Testbench build only. The shared packages hold parameters for other units,
# and the model keeps its state in blocking assignments inside clocked processes.
ATOMIC_UNIT_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ

.PHONY: test-atomic-unit
test-atomic-unit:
	@mkdir -p $(ATOMIC_UNIT_DIR)
	verilator --binary --timing --assert -Wall $(ATOMIC_UNIT_WAIVERS) -O1 -j 2 \
		--x-initial unique --x-assign unique \
		--top-module tb_atomic_unit -Mdir $(ATOMIC_UNIT_DIR)/obj -o atomic_unit_tb \
		-F $(ATOMIC_UNIT_RTL)/rtl/rpf_sim.f dv/atomic_unit/tb_atomic_unit.sv \
		$(abspath dv/atm_fpu/atm_fpu_model.cpp) > $(ATOMIC_UNIT_DIR)/build.log 2>&1 \
		|| (cat $(ATOMIC_UNIT_DIR)/build.log; exit 1)
	@for seed in $(ATOMIC_UNIT_SEEDS); do \
		$(ATOMIC_UNIT_DIR)/obj/atomic_unit_tb +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
			> $(ATOMIC_UNIT_DIR)/seed$$seed.log 2>&1; \
		grep -E "^(integer edge cases|float edge cases|back to back|float halves|add then next|fill and copy|loss in stream|results|line checks|far mode|atomic unit test)" $(ATOMIC_UNIT_DIR)/seed$$seed.log; \
		grep -q "^atomic unit test PASS" $(ATOMIC_UNIT_DIR)/seed$$seed.log \
			|| { grep -E "^FAIL|Assertion|%Error" $(ATOMIC_UNIT_DIR)/seed$$seed.log | head -20; \
			     echo "test-atomic-unit: seed $$seed failed"; exit 1; }; \
	done
