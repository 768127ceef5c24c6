`verilator_config

// The shared packages carry constants and field helpers for every unit,
// and one unit alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"

// The saturation case loads counters near the top through the hierarchy.
lint_off -rule MULTIDRIVEN -file "*rtl/regs/rpf_regs.sv" -match "*err_count_r*"
lint_off -rule MULTIDRIVEN -file "*rtl/regs/rpf_regs.sv" -match "*perf_count_r*"
