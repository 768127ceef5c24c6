[tasks]
all

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rpf_dir_decide_formal rpf_pkg.sv rpf_core_pkg.sv rpf_dir_pkg.sv rpf_pick_first.sv rpf_dir_decide.sv dir_decide_formal.sv
hierarchy -top rpf_dir_decide_formal
chformal -assert -remove a:src=rpf_dir_decide.sv*
prep -top rpf_dir_decide_formal

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/dir/rpf_dir_pkg.sv
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/dir/rpf_dir_decide.sv
dir_decide_formal.sv
