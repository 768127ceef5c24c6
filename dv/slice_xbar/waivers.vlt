`verilator_config

// The shared packages carry constants and field helpers for every unit,
// and one unit alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
