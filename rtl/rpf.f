// Synthesis sources in compile order, paths relative to this folder (read with -F)
pkg/rpf_pkg.sv
pkg/rpf_core_pkg.sv
common/rpf_secded_pkg.sv
common/rpf_secded_enc.sv
common/rpf_secded_dec.sv
common/rpf_pick_first.sv
common/rpf_rr_arb.sv
common/rpf_fifo.sv
common/rpf_ram_1r1w.sv
