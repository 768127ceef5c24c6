[tasks]
all

[options]
all: mode prove
all: depth 4

[engines]
all: smtbmc bitwuzla

[script]
all: read_slang -D FORMAL --top rpf_dir_arb_formal -G LIMIT_MIN=0 -G LIMIT_MAX=255 rpf_pkg.sv rpf_core_pkg.sv rpf_dir_pkg.sv rpf_pick_first.sv rpf_rr_arb.sv rpf_dir_arb.sv dir_arb_formal.sv
prep -top rpf_dir_arb_formal

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/dir/rpf_dir_pkg.sv
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/common/rpf_rr_arb.sv
../../build/formal/rtl/dir/rpf_dir_arb.sv
dir_arb_formal.sv
