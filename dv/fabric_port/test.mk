TESTS += test-fabric-port

# Testbench builds only. The shared packages hold parameters for other units,
# and the reference models read parts of wide structs and keep their state in
# blocking assignments inside clocked processes.
FABRIC_PORT_WAIVERS := -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-BLKSEQ

FABRIC_PORT_DIR := build/fabric_port
FABRIC_PORT_SEEDS := 1 2 3 4
FABRIC_PORT_SRCS := -F rtl/rpf_sim.f dv/fabric_port/rpf_fabric_port_tb.sv

.PHONY: test-fabric-port
test-fabric-port:
	@mkdir -p $(FABRIC_PORT_DIR)
	verilator --binary --timing --assert -Wall $(COV_VFLAGS) $(FABRIC_PORT_WAIVERS) -O1 -j $(JOBS) \
		--x-initial unique --x-assign unique \
		--top-module rpf_fabric_port_tb -Mdir $(FABRIC_PORT_DIR)/obj -o fabric_port_tb \
		$(FABRIC_PORT_SRCS) > $(FABRIC_PORT_DIR)/build.log 2>&1 \
		|| (cat $(FABRIC_PORT_DIR)/build.log; exit 1)
	@for seed in $(FABRIC_PORT_SEEDS); do \
		$(FABRIC_PORT_DIR)/obj/fabric_port_tb +seed=$$seed +verilator+rand+reset+2 \
			+verilator+seed+$$seed $(call cov_file,$@.$$seed) \
			> $(FABRIC_PORT_DIR)/seed$$seed.log 2>&1 \
			|| { tail -30 $(FABRIC_PORT_DIR)/seed$$seed.log; \
			     echo "test-fabric-port: seed $$seed failed"; exit 1; }; \
		grep -E "^(flits|retry|directory|resets|withholding|fabric port test)" \
			$(FABRIC_PORT_DIR)/seed$$seed.log; \
	done
