foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

# modelled units are timing models written by syn/model.tcl, the other units their netlists
foreach unit $::env(WDW_UNITS) {
  if {[lsearch -exact $::env(WDW_MODELS) $unit] >= 0} {
    read_liberty $::env(WDW_RESULTS)/$unit/base/wdw_${unit}_wc.lib
  } else {
    read_verilog $::env(WDW_RESULTS)/$unit/base/1_2_yosys.v
  }
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design wdw_top
read_sdc $::env(SDC_FILE)

# the reset net has no buffer tree until floorplan, so its paths are timed only after placement
set_false_path -from [get_ports i_rst_n]

proc report_value {file key} {
  set in [open $file]
  set text [read $in]
  close $in
  if {![regexp -line "^$key (\\S+)\$" $text -> value]} {
    error "$file has no $key line"
  }
  return $value
}

proc slack_text {slack} {
  if {$slack eq "" || [string is double -strict $slack] == 0 || abs($slack) > 1e20} {
    return unconstrained
  }
  return [format %.1f $slack]
}

# glue logic of the top level
set cells 0
set macros 0
set area 0.0
foreach cell [get_cells *] {
  set master [get_property $cell ref_name]
  if {[lsearch -exact $::env(WDW_UNITS) [string range $master 4 end]] >= 0} {
    continue
  }
  incr cells
  if {[string match fake* $master]} {
    incr macros
  }
  set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
}
set top_cells $cells

# every unit counted once per instance, with the figures of its own synthesis report
set slack [worst_slack -max]
set worst $slack
set lines {}
foreach unit $::env(WDW_UNITS) {
  set count [llength [get_cells -filter "ref_name == wdw_$unit" *]]
  set synth_report $::env(WDW_REPORTS)/$unit/base/wdw_synth.rpt
  set unit_cells [report_value $synth_report cells]
  incr cells [expr {$count * $unit_cells}]
  incr macros [expr {$count * [report_value $synth_report macros]}]
  set area [expr {$area + $count * [report_value $synth_report area_um2]}]
  if {[lsearch -exact $::env(WDW_MODELS) $unit] >= 0} {
    set internal [report_value $::env(REPORTS_DIR)/wdw_${unit}_model.rpt internal_setup_wc]
    if {$internal ne "unconstrained" && $internal < $worst} {
      set worst $internal
    }
    lappend lines "model wdw_$unit instances $count cells $unit_cells internal_setup_wc $internal"
  } else {
    lappend lines "netlist wdw_$unit instances $count cells $unit_cells"
  }
}

set out [open $::env(REPORTS_DIR)/wdw_synth.rpt w]
puts $out "block wdw_top"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" $area]
puts $out "setup_wc [slack_text $worst]"
puts $out "top_cells $top_cells"
puts $out "top_setup_wc [slack_text $slack]"
foreach line $lines {
  puts $out $line
}
close $out
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1 >> $::env(REPORTS_DIR)/wdw_synth.rpt
puts [exec cat $::env(REPORTS_DIR)/wdw_synth.rpt]
