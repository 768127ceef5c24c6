`verilator_config

// The shared packages carry constants and helpers for every unit, and one unit
// alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"

// The testbench models keep their scoreboards in blocking variables inside the
// clocked process, so each check sees the updates made earlier in the same cycle.
lint_off -rule BLKSEQ -file "*dv/snoop_engine/*"
// Random stimulus is drawn as 32-bit values and cut to field widths.
lint_off -rule WIDTHEXPAND -file "*dv/snoop_engine/*"
lint_off -rule WIDTHTRUNC -file "*dv/snoop_engine/*"
// The models read only the fields the contract defines for each case.
lint_off -rule UNUSEDSIGNAL -file "*dv/snoop_engine/*"
