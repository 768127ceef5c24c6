# Timing at both corners, wiring and routing faults of the final layout, one figure a line

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# TIMING
foreach corner $::env(CORNERS) {
  puts "figure setup_wns_$corner [worst_slack -max -corner $corner]"
  puts "figure hold_wns_$corner [worst_slack -min -corner $corner]"
  puts "figure setup_tns_$corner [total_negative_slack -max -corner $corner]"
  puts "figure hold_tns_$corner [total_negative_slack -min -corner $corner]"
}
report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout}
report_checks -path_delay min -corner BC -group_path_count 5

# Ports without a delay and endpoints without a check are not timed at all.
check_setup -verbose -unconstrained_endpoints

# DESIGN RULES
# The counts of sta take every corner at once, so each corner's count is taken from its own list
# of violators. The corner counts must agree with those of sta, which a list in another form
# would not, and the limit of the worst check is printed to show that there is a limit at all.
proc violators {check corner} {
  sta::redirect_string_begin
  report_check_types -$check -violators -corner $corner
  set listing [sta::redirect_string_end]
  puts -nonewline $listing
  return [regexp -all {\(VIOLATED\)} $listing]
}

foreach check {slew capacitance fanout} {
  foreach corner $::env(CORNERS) {
    puts "figure ${check}_violators_$corner [violators max_$check $corner]"
  }
  puts "figure ${check}_violators_all [sta::max_${check}_violation_count]"
  puts "figure ${check}_limit [sta::max_${check}_check_limit]"
}

# WIRING
# A net with two or more pins and no wire was left unrouted.
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts "figure routed_nets $routed"
puts "figure unrouted_nets $unrouted"

# SIZE
puts "figure instances [llength [$block getInsts]]"
puts "figure core_area [format %.1f [expr {[[$block getCoreArea] area] / double([$block getDbUnitsPerMicron]) ** 2}]]"
