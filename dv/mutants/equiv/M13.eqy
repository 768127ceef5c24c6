[gold]
read_slang --ignore-assertions --top rpf_snoop_engine rtl/pkg/rpf_pkg.sv rtl/pkg/rpf_core_pkg.sv rtl/common/rpf_pick_first.sv rtl/common/rpf_rr_arb.sv rtl/snp/rpf_snp_pkg.sv rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
opt_clean -purge

[gate]
read_slang --ignore-assertions --top rpf_snoop_engine build/mutants/M13/rtl/pkg/rpf_pkg.sv build/mutants/M13/rtl/pkg/rpf_core_pkg.sv build/mutants/M13/rtl/common/rpf_pick_first.sv build/mutants/M13/rtl/common/rpf_rr_arb.sv build/mutants/M13/rtl/snp/rpf_snp_pkg.sv build/mutants/M13/rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
opt_clean -purge

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *_r

[strategy sat]
use sat
depth 2
