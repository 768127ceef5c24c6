# Original and faulty copy, flattened, memories as registers
read_slang --ignore-assertions --top rpf_recall_engine gold/rtl/pkg/rpf_pkg.sv gold/rtl/pkg/rpf_core_pkg.sv gold/rtl/common/rpf_pick_first.sv gold/rtl/common/rpf_rr_arb.sv gold/rtl/common/rpf_fifo.sv gold/rtl/rcl/rpf_rcl_pkg.sv gold/rtl/rcl/rpf_rcl_lines.sv gold/rtl/rcl/rpf_rcl_issue.sv gold/rtl/rcl/rpf_rcl_slots.sv gold/rtl/rcl/rpf_rcl_cam.sv gold/rtl/rcl/rpf_rcl_timers.sv gold/rtl/rcl/rpf_recall_engine.sv
prep -flatten -top rpf_recall_engine
memory_map
opt_clean
rename rpf_recall_engine gold
design -save gold
design -reset
read_slang --ignore-assertions --top rpf_recall_engine gate/rtl/pkg/rpf_pkg.sv gate/rtl/pkg/rpf_core_pkg.sv gate/rtl/common/rpf_pick_first.sv gate/rtl/common/rpf_rr_arb.sv gate/rtl/common/rpf_fifo.sv gate/rtl/rcl/rpf_rcl_pkg.sv gate/rtl/rcl/rpf_rcl_lines.sv gate/rtl/rcl/rpf_rcl_issue.sv gate/rtl/rcl/rpf_rcl_slots.sv gate/rtl/rcl/rpf_rcl_cam.sv gate/rtl/rcl/rpf_rcl_timers.sv gate/rtl/rcl/rpf_recall_engine.sv
prep -flatten -top rpf_recall_engine
memory_map
opt_clean
rename rpf_recall_engine gate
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
