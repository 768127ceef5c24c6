`verilator_config

// The shared packages carry constants and field helpers for every unit,
// and one unit alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"

// The testbench model keeps sets, ways and counts in plain integers.
lint_off -rule WIDTHEXPAND -file "*dv/ras/tb_ras.sv"
lint_off -rule WIDTHTRUNC -file "*dv/ras/tb_ras.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/ras/tb_ras.sv"
// The slice models drive their inputs at the falling edge with blocking assignments.
lint_off -rule BLKSEQ -file "*dv/ras/tb_ras.sv"
