# Original and faulty copy, flattened, memories as registers
read_slang --ignore-assertions --top rpf_snoop_engine gold/rtl/pkg/rpf_pkg.sv gold/rtl/pkg/rpf_core_pkg.sv gold/rtl/common/rpf_pick_first.sv gold/rtl/common/rpf_rr_arb.sv gold/rtl/snp/rpf_snp_pkg.sv gold/rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
memory_map
opt_clean
rename rpf_snoop_engine gold
design -save gold
design -reset
read_slang --ignore-assertions --top rpf_snoop_engine gate/rtl/pkg/rpf_pkg.sv gate/rtl/pkg/rpf_core_pkg.sv gate/rtl/common/rpf_pick_first.sv gate/rtl/common/rpf_rr_arb.sv gate/rtl/snp/rpf_snp_pkg.sv gate/rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
memory_map
opt_clean
rename rpf_snoop_engine gate
design -copy-from gold -as gold gold

# Signals of equal name are paired, registers included
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -short
equiv_simple
equiv_induct
equiv_status -assert
