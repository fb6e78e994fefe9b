source [file join [file dirname [info script]] io_latency.tcl]

# Each corner is timed in a mode of its own, so that setup and hold repair see that corner's
# io_clock latency. The modes start from the constraints the step has loaded, which hold the
# propagated clocks after CTS.
set corner_state [file join $::env(OBJECTS_DIR) corner_state.sdc]
write_sdc -no_timestamp $corner_state

foreach corner {WC BC} {
  read_sdc -mode $corner $corner_state
}
foreach corner {WC BC} {
  set_mode $corner
  set_clock_latency -source [dict get $io_latency $corner] [get_clocks io_clock]
}

# routed parasitics for sign-off
set spef_args {}
if {[info exists ::env(WDW_SPEF)]} {
  read_spef -name routed $::env(WDW_SPEF)
  set spef_args {-spef routed}
}

foreach corner {WC BC} {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES) {*}$spef_args
}

# set_scene fails in this OpenROAD build (no set_scene_cmd), so the command scene is set through
# the sta namespace
set_mode WC
sta::set_cmd_scene [sta::find_scene WC]

# The estimator sizes its layer tables by the scenes that exist at its first set_layer_rc, so
# the platform's layer RC is set only now. This file is the flow's LAYER_PARASITICS_FILE for that
# reason.
source $::env(PLATFORM_DIR)/setRC.tcl
