# Original and faulty copy, flattened, memories as registers
read_slang --ignore-assertions --top rpf_snoop_engine gold/rtl/pkg/rpf_pkg.sv gold/rtl/pkg/rpf_core_pkg.sv gold/rtl/common/rpf_pick_first.sv gold/rtl/common/rpf_rr_arb.sv gold/rtl/snp/rpf_snp_pkg.sv gold/rtl/snp/rpf_snp_answer.sv gold/rtl/snp/rpf_snp_fence.sv gold/rtl/snp/rpf_snp_send.sv gold/rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
memory_map
opt_clean
rename rpf_snoop_engine gold
design -save gold
design -reset
read_slang --ignore-assertions --top rpf_snoop_engine gate/rtl/pkg/rpf_pkg.sv gate/rtl/pkg/rpf_core_pkg.sv gate/rtl/common/rpf_pick_first.sv gate/rtl/common/rpf_rr_arb.sv gate/rtl/snp/rpf_snp_pkg.sv gate/rtl/snp/rpf_snp_answer.sv gate/rtl/snp/rpf_snp_fence.sv gate/rtl/snp/rpf_snp_send.sv gate/rtl/snp/rpf_snoop_engine.sv
prep -flatten -top rpf_snoop_engine
memory_map
opt_clean
rename rpf_snoop_engine gate
design -copy-from gold -as gold gold

# Registers alone become inputs and outputs of equal name, so the miter compares the next state and
# the outputs of both copies from any one state. An undefined bit of the original matches anything.
expose -evert-dff gold/t:*ff* gate/t:*ff*
opt_clean
miter -equiv -flatten -ignore_gold_x gold gate miter
hierarchy -top miter
opt -fast
sat -verify -enable_undef -set-def-inputs -prove trigger 0 miter
