[tasks]
limit3
limit1

[options]
mode bmc
limit3: depth 30
limit1: depth 30

[engines]
abc bmc3

[script]
limit3: read_slang -D FORMAL --top rpf_dir_arb_formal -G LIMIT_MIN=3 -G LIMIT_MAX=6 -G BOUND=24 rpf_pkg.sv rpf_core_pkg.sv rpf_dir_pkg.sv rpf_pick_first.sv rpf_rr_arb.sv rpf_dir_arb.sv dir_arb_formal.sv
limit1: read_slang -D FORMAL --top rpf_dir_arb_formal -G LIMIT_MIN=1 -G LIMIT_MAX=2 -G BOUND=24 rpf_pkg.sv rpf_core_pkg.sv rpf_dir_pkg.sv rpf_pick_first.sv rpf_rr_arb.sv rpf_dir_arb.sv dir_arb_formal.sv
prep -top rpf_dir_arb_formal

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/dir/rpf_dir_pkg.sv
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/common/rpf_rr_arb.sv
../../build/formal/rtl/dir/rpf_dir_arb.sv
dir_arb_formal.sv
