if {[llength $argv] < 4} {
  puts stderr "synth.tcl: expected TOP SDC OUT_DIR SOURCES.."
  exit 2
}
set sources [lassign $argv top sdc out_dir]
file mkdir $out_dir

# LIBRARIES
# The first library sets the time unit, so the standard cells (ps) go ahead of the macros (ns).
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_CELL_LIBS)
read_liberty $::env(SYNTH_MACRO_LIBS)
set_thread_count $::env(SYNTH_THREADS)

# DESIGN
read_rtl -top $top {*}$sources
set_reset_inputs $::env(SYNTH_RESET)
set_design_rules -same_polarity

# Arrays over the limit must be macros behind the RAM wrapper. A larger limit is for exploration only.
if {[info exists ::env(SYNTH_MEMORY_MAX_BITS)] && $::env(SYNTH_MEMORY_MAX_BITS) ne ""} {
  set_memory_limit $::env(SYNTH_MEMORY_MAX_BITS)
}

# CONSTRAINTS AND BUILD
# For layout the inner stages and the reference of the equivalence check are written too.
read_sdc $sdc
if {[info exists ::env(SYNTH_EQUIV)] && $::env(SYNTH_EQUIV) ne ""} {
  synthesize -stages $out_dir/stages
  write_netlist $out_dir/$top.v
  write_reference -findings $out_dir/ref.findings $out_dir/ref.v
} else {
  synthesize
  write_netlist $out_dir/$top.v
}

# REPORTS
# Slacks are taken at the period of the SDC, so a clock that is out of reach is never relaxed.
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 10 -as_given > $out_dir/paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/failing.rpt

set summary [open $out_dir/slack.rpt w]
puts $summary "worst setup slack [worst_slack -max -as_given]"
puts $summary "total negative slack [total_negative_slack -max -as_given]"
close $summary
