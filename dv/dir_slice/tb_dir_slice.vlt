`verilator_config
// The shared packages hold more than one unit reads, and their own lint run covers them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*.sv"
