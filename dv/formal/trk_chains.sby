[tasks]
n4
cover

[options]
n4: mode prove
n4: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rpf_trk_chains_formal -G N=4 rpf_pkg.sv rpf_core_pkg.sv rpf_trk_pkg.sv rpf_pick_first.sv rpf_trk_admit.sv rpf_trk_entry.sv trk_chains_formal.sv
prep -top rpf_trk_chains_formal
memory_map
opt_clean

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/trk/rpf_trk_pkg.sv
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/trk/rpf_trk_admit.sv
../../build/formal/rtl/trk/rpf_trk_entry.sv
trk_chains_formal.sv
