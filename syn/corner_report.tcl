# Corner and size report

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report_file w]
puts "writing $report_file"

# Write die and core area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
proc box_area {box dbu} {
  expr {double([$box dx]) * [$box dy] / ($dbu * $dbu)}
}
set die [$block getDieArea]
set core [$block getCoreArea]
puts $out [format "die_area_um2 %.1f" [box_area $die $dbu]]
puts $out [format "die_size_um %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $out [format "core_area_um2 %.1f" [box_area $core $dbu]]

# Count logic cells and macros, leaving out fill, taps and decaps
set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || [string match TAPCELL* [$master getName]] \
              || [string match DECAP* [$master getName]] || [string match FILLER* [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "physical_cells $physical"

# Count signal nets of two or more pins that carry no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# Count ports without a delay and endpoints without a check
with_output_to_variable unconstrained_text {
  check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay
}
set unconstrained 0
foreach {match number} [regexp -all -inline {There (?:is|are) ([0-9]+) } $unconstrained_text] {
  incr unconstrained $number
}
if {$unconstrained == 0 && [string trim $unconstrained_text] ne ""} {
  error "cannot read the constraint check: $unconstrained_text"
}
set constraint_file [open $::env(REPORTS_DIR)/6_constraints.rpt w]
puts -nonewline $constraint_file $unconstrained_text
close $constraint_file
puts $out "unconstrained_items $unconstrained"

# Sum the slack of the failing endpoints of one scene, optionally of some
# endpoints only
proc scene_slack {scene delay {endpoints {}}} {
  set to {}
  if {[llength $endpoints] > 0} {
    set to [list -to $endpoints]
  }
  set worst ""
  set total 0.0
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
               -endpoint_path_count 1 -slack_max 0.0 {*}$to]
  foreach path $paths {
    set slack [get_property $path slack]
    set total [expr {$total + $slack}]
  }
  # One path comes back for each path group, the reset pins' group among them
  foreach path [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
                  -endpoint_path_count 1 {*}$to] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    error "no constrained path in scene $scene"
  }
  list $worst $total [llength $paths]
}

# Write setup at WC and hold at BC
lassign [scene_slack WC max] wns tns failing
puts $out [format "setup_wns_ps_WC %.1f" $wns]
puts $out [format "setup_tns_ps_WC %.1f" $tns]
puts $out "setup_failing_endpoints_WC $failing"
lassign [scene_slack BC min] wns tns failing
puts $out [format "hold_wns_ps_BC %.1f" $wns]
puts $out [format "hold_tns_ps_BC %.1f" $tns]
puts $out "hold_failing_endpoints_BC $failing"
lassign [scene_slack WC min] wns tns failing
puts $out [format "hold_wns_ps_WC %.1f" $wns]
lassign [scene_slack BC max] wns tns failing
puts $out [format "setup_wns_ps_BC %.1f" $wns]

# Write recovery at WC and removal at BC, the checks of the reset release
set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
  error "no asynchronous reset pin to time"
}
lassign [scene_slack WC max $async_pins] wns tns failing
puts $out [format "recovery_wns_ps_WC %.1f" $wns]
puts $out "recovery_failing_endpoints_WC $failing"
lassign [scene_slack BC min $async_pins] wns tns failing
puts $out [format "removal_wns_ps_BC %.1f" $wns]
puts $out "removal_failing_endpoints_BC $failing"
close $out

# Write the worst setup path at WC and hold path at BC
report_checks -path_delay max -scenes WC -format full_clock_expanded > $::env(REPORTS_DIR)/6_worst_setup_WC.rpt
report_checks -path_delay min -scenes BC -format full_clock_expanded > $::env(REPORTS_DIR)/6_worst_hold_BC.rpt
report_checks -path_delay max -scenes WC -to $async_pins -format full_clock_expanded > $::env(REPORTS_DIR)/6_worst_recovery_WC.rpt
report_checks -path_delay min -scenes BC -to $async_pins -format full_clock_expanded > $::env(REPORTS_DIR)/6_worst_removal_BC.rpt
