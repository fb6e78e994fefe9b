source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(WDW_STAGE)
set report_file $::env(REPORTS_DIR)/wdw_$stage.rpt

# syn/corners.tcl, run by load_design, gives each corner its own mode and io_clock latency
set ::env(WDW_SDC) $::env(SDC_FILE)
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # the reset net has no buffer tree until floorplan, so its paths are timed only after placement
  set reset [get_ports -quiet i_rst_n]
  if {[llength $reset] > 0} {
    in_each_corner {
      set_false_path -from $reset
    }
  }
  set slack_checks {{setup WC max}}
} else {
  set ::env(WDW_SPEF) $::env(RESULTS_DIR)/6_final.spef
  load_design 6_final.odb 6_final.sdc
  in_each_corner {
    set_propagated_clock [all_clocks]
  }
  set slack_checks {{setup WC max} {setup BC max} {hold WC min} {hold BC min}}
}

# cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

set out [open $report_file w]
puts $out "block $::env(DESIGN_NAME)"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]

# worst and total negative slack per check and corner
foreach check $slack_checks {
  lassign $check kind corner min_max
  set name ${kind}_[string tolower $corner]
  set slack [worst_slack -$min_max -scene $corner]
  if {$slack eq "" || [string is double -strict $slack] == 0 || abs($slack) > 1e20} {
    puts $out "$name unconstrained"
  } else {
    puts $out [format "%s %.1f" $name $slack]
  }
  if {$stage eq "final"} {
    puts $out [format "%s_tns %.1f" $name [total_negative_slack -$min_max -scene $corner]]
  }
}

if {$stage eq "final"} {
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
  puts $out [format "utilization_pct %.1f" [expr {100.0 * $area / $core_area}]]
  puts $out "routed [design_is_routed]"

  # Clock arrival at every flop and macro clock pin, the figures the io_clock latency of the SDC
  # is taken from. A pin's latest arrival over both corners is its slow-corner arrival and its
  # earliest the fast-corner one.
  set sinks [all_registers -clock_pins]
  foreach {corner property} {wc arrival_max_rise bc arrival_min_rise} {
    set arrivals {}
    foreach pin $sinks {
      lappend arrivals [get_property $pin $property]
    }
    set arrivals [lsort -real $arrivals]
    set total 0.0
    foreach arrival $arrivals {
      set total [expr {$total + $arrival}]
    }
    puts $out [format "tree_%s_min %.1f" $corner [lindex $arrivals 0]]
    puts $out [format "tree_%s_mean %.1f" $corner [expr {$total / [llength $arrivals]}]]
    puts $out [format "tree_%s_max %.1f" $corner [lindex $arrivals end]]
  }
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {[file exists $drc_file]} {
    set drc [open $drc_file]
    puts $out "drc_violations [regexp -all {violation type} [read $drc]]"
    close $drc
  }
}
close $out

# worst paths
foreach check $slack_checks {
  lassign $check kind corner min_max
  report_checks -path_delay $min_max -scenes $corner -group_path_count 1 \
    -format full_clock_expanded -fields {fanout cap slew} -digits 1 >> $report_file
}

puts [exec cat $report_file]
