source [file join [file dirname [info script]] io_latency.tcl]

# Each corner is timed in a mode of its own, so that setup and hold repair see that corner's
# io_clock latency. A flow step starts the modes from the constraints it has loaded, which hold
# the propagated clocks after CTS, and syn/sta.tcl from the source constraints (WDW_SDC).
if {[info exists ::env(WDW_SDC)]} {
  set corner_sdc $::env(WDW_SDC)
} else {
  set corner_sdc [file join $::env(OBJECTS_DIR) corner_state.sdc]
  write_sdc -no_timestamp $corner_sdc
}

# routed parasitics for sign-off
set spef_args {}
if {[info exists ::env(WDW_SPEF)]} {
  read_spef -name routed $::env(WDW_SPEF)
  set spef_args {-spef routed}
}

foreach corner {WC BC} {
  set_mode $corner
}
foreach corner {WC BC} {
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES) {*}$spef_args
}

# SDC commands go to the mode of the command scene rather than the command mode, and set_scene
# fails in this OpenROAD build (no set_scene_cmd), so the command scene is set through the sta
# namespace. A mode reads its constraints only once its scene exists, or it loses the port loads.
proc in_each_corner {body} {
  foreach corner {WC BC} {
    sta::set_cmd_scene [sta::find_scene $corner]
    set_mode $corner
    uplevel 1 [list set corner $corner]
    uplevel 1 $body
  }
  sta::set_cmd_scene [sta::find_scene WC]
  set_mode WC
}

in_each_corner {
  read_sdc $corner_sdc
  set_clock_latency -source [dict get $io_latency $corner] [get_clocks io_clock]
}

# The estimator sizes its layer tables by the scenes that exist at its first set_layer_rc, so
# the platform's layer RC is set only now. This file is the flow's LAYER_PARASITICS_FILE for that
# reason.
source $::env(PLATFORM_DIR)/setRC.tcl
