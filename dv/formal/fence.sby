[tasks]
small

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rpf_fence_formal -G COUNT_W=5 -G PERF_PORTS=2 rpf_pkg.sv rpf_core_pkg.sv rpf_pick_first.sv rpf_rr_arb.sv rpf_fifo.sv rpf_fence_engine.sv fence_formal.sv
prep -top rpf_fence_formal
memory_map
opt_clean

[files]
../../build/formal/rtl/pkg/rpf_pkg.sv
../../build/formal/rtl/pkg/rpf_core_pkg.sv
../../build/formal/rtl/common/rpf_pick_first.sv
../../build/formal/rtl/common/rpf_rr_arb.sv
../../build/formal/rtl/common/rpf_fifo.sv
../../build/formal/rtl/fence/rpf_fence_engine.sv
fence_formal.sv
