// Atomic unit sources in compile order for a synthesis run of the unit alone, paths relative to this folder (read with -F)
../xbar/rpf_xbar_pkg.sv
rpf_atm_pkg.sv
rpf_atm_alu.sv
rpf_atm_fpadd.sv
rpf_atm_lru.sv
rpf_atm_queue.sv
rpf_atm_pipe.sv
rpf_atm_acq.sv
rpf_atomic_unit.sv
