# units are timed one after another in one OpenROAD run, so the libraries are read once
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}

proc slack_text {slack} {
  if {$slack eq "" || [string is double -strict $slack] == 0 || abs($slack) > 1e20} {
    return unconstrained
  }
  return [format %.1f $slack]
}

foreach unit $::env(WDW_UNITS) {
  set name wdw_$unit
  set dir $::env(WDW_RESULTS)/$unit/base
  read_verilog $dir/1_2_yosys.v
  link_design $name
  read_sdc $::env(SDC_FILE)

  # the reset net has no buffer tree until floorplan, so its paths are timed only after placement
  set reset [get_ports -quiet i_rst_n]
  if {[llength $reset] > 0} {
    set_false_path -from $reset
  }

  write_timing_model -library_name ${name}_wc -cell_name $name $dir/${name}_wc.lib

  # paths that start and end inside the unit
  set_false_path -from [all_inputs -no_clocks]
  set_false_path -to [all_outputs]

  set out [open $::env(REPORTS_DIR)/${name}_model.rpt w]
  puts $out "block $name"
  puts $out "internal_setup_wc [slack_text [worst_slack -max]]"
  close $out
  report_checks -path_delay max -group_path_count 1 -digits 1 \
    >> $::env(REPORTS_DIR)/${name}_model.rpt
}
