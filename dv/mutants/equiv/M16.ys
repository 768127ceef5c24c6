# Original and faulty copy, flattened, memories as registers, inside a wrapper that keeps read
# line ids below the 96 lines
read_slang --ignore-assertions --top rpf_line_buffer_env gold/rtl/pkg/rpf_pkg.sv gold/rtl/pkg/rpf_core_pkg.sv gold/rtl/common/rpf_ram_1r1w.sv gold/rtl/sim/fakeregfile_128x64.sv gold/rtl/lb/rpf_lb_pkg.sv gold/rtl/lb/rpf_line_buffer.sv gold/dv/mutants/equiv/M16_env.sv
prep -flatten -top rpf_line_buffer_env
memory_map
opt_clean
rename rpf_line_buffer_env gold
design -save gold
design -reset
read_slang --ignore-assertions --top rpf_line_buffer_env gate/rtl/pkg/rpf_pkg.sv gate/rtl/pkg/rpf_core_pkg.sv gate/rtl/common/rpf_ram_1r1w.sv gate/rtl/sim/fakeregfile_128x64.sv gate/rtl/lb/rpf_lb_pkg.sv gate/rtl/lb/rpf_line_buffer.sv gate/dv/mutants/equiv/M16_env.sv
prep -flatten -top rpf_line_buffer_env
memory_map
opt_clean
rename rpf_line_buffer_env gate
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
