`verilator_config

// Field helpers and constants of the shared package use only part of their
// arguments, and not every constant is used by a given build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rpf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rpf_core_pkg.sv"
