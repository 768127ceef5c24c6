# Original and faulty copy, flattened, memories as registers
read_slang --ignore-assertions --top rpf_atomic_unit gold/rtl/pkg/rpf_pkg.sv gold/rtl/pkg/rpf_core_pkg.sv gold/rtl/common/rpf_pick_first.sv gold/rtl/common/rpf_rr_arb.sv gold/rtl/common/rpf_fifo.sv gold/rtl/common/rpf_ram_1r1w.sv gold/rtl/sim/fakeregfile_128x64.sv gold/rtl/xbar/rpf_xbar_pkg.sv gold/rtl/atm/rpf_atm_pkg.sv gold/rtl/atm/rpf_atm_alu.sv gold/rtl/atm/rpf_atm_fpadd.sv gold/rtl/atm/rpf_atm_lru.sv gold/rtl/atm/rpf_atm_queue.sv gold/rtl/atm/rpf_atm_pipe.sv gold/rtl/atm/rpf_atm_acq.sv gold/rtl/atm/rpf_atomic_unit.sv
prep -flatten -top rpf_atomic_unit
memory_map
opt_clean
rename rpf_atomic_unit gold
design -save gold
design -reset
read_slang --ignore-assertions --top rpf_atomic_unit gate/rtl/pkg/rpf_pkg.sv gate/rtl/pkg/rpf_core_pkg.sv gate/rtl/common/rpf_pick_first.sv gate/rtl/common/rpf_rr_arb.sv gate/rtl/common/rpf_fifo.sv gate/rtl/common/rpf_ram_1r1w.sv gate/rtl/sim/fakeregfile_128x64.sv gate/rtl/xbar/rpf_xbar_pkg.sv gate/rtl/atm/rpf_atm_pkg.sv gate/rtl/atm/rpf_atm_alu.sv gate/rtl/atm/rpf_atm_fpadd.sv gate/rtl/atm/rpf_atm_lru.sv gate/rtl/atm/rpf_atm_queue.sv gate/rtl/atm/rpf_atm_pipe.sv gate/rtl/atm/rpf_atm_acq.sv gate/rtl/atm/rpf_atomic_unit.sv
prep -flatten -top rpf_atomic_unit
memory_map
opt_clean
rename rpf_atomic_unit gate
design -copy-from gold -as gold gold

# Registers alone become inputs and outputs of equal name, so the miter compares the next state and
# the outputs of both copies from any one state. An undefined bit of the original matches anything.
# A register that drives one field of a wider net is everted only once the net is split.
splitnets -driver
expose -evert-dff gold/t:*ff* gate/t:*ff*
opt_clean
miter -equiv -flatten -ignore_gold_x gold gate miter
hierarchy -top miter
opt -fast
sat -verify -enable_undef -set-def-inputs -prove trigger 0 miter
