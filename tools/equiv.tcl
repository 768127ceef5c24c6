if {[llength $argv] < 5} {
  puts stderr "equiv.tcl: expected TOP SDC OUT_DIR BOXES SOURCES.."
  exit 2
}
set sources [lassign $argv top sdc out_dir boxes]
file mkdir $out_dir

# LIBRARIES
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_CELL_LIBS)
read_liberty $::env(SYNTH_MACRO_LIBS)
set_thread_count $::env(SYNTH_THREADS)

# DESIGN
# Modules that the change left alone stay black boxes, one for each set of parameters, so the
# check compares only the logic around them.
set box_flags {}
foreach box $boxes {
  lappend box_flags -blackbox $box
}
if {[llength $boxes] > 0} {
  lappend box_flags -boxes_by_parameters
}
read_rtl -top $top {*}$box_flags {*}$sources
set_reset_inputs $::env(SYNTH_RESET)
set_design_rules -same_polarity

# BUILD
read_sdc $sdc
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
