[tasks]
full

[options]
mode bmc
depth 6

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top rpf_rcl_slots_formal rpf_pkg.sv rpf_core_pkg.sv rpf_rcl_slots.sv rcl_slots_formal.sv
prep -top rpf_rcl_slots_formal

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/rcl/rpf_rcl_slots.sv
rcl_slots_formal.sv
