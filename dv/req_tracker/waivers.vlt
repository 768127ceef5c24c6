`verilator_config

// The shared packages carry constants and field helpers for every unit,
// and one unit alone leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"

// The testbench indexes its tables with int variables and reads only the
// fields of a flit that the case at hand defines.
lint_off -rule UNUSEDSIGNAL -file "*dv/req_tracker/tb_req_tracker.sv"

// A new model transaction starts from an unwritten record.
lint_off -rule UNDRIVEN -file "*dv/req_tracker/tb_req_tracker.sv" -match "*blank*"

// One shared model of the tracker entry keeps the simulator build short.
no_inline -module "rpf_trk_entry"

// The pick tree keeps all its nodes in one array, which the simulator
// reads as a loop although every node depends only on its children.
lint_off -rule UNOPTFLAT -file "*rtl/common/rpf_pick_first.sv"

// The fence stamps' bench reads only a few constants of the tracker's package.
lint_off -rule UNUSEDPARAM -file "*rtl/trk/rpf_trk_pkg.sv"
