`verilator_config

// The shared packages carry constants and helpers for every unit, and one unit
// alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"

// The models read only the fields the contract defines for each case.
lint_off -rule UNUSEDSIGNAL -file "*dv/fence_engine/*"
// Model records hold ints filled from narrower port fields.
lint_off -rule WIDTHEXPAND -file "*dv/fence_engine/*"
lint_off -rule WIDTHTRUNC -file "*dv/fence_engine/*"
