set clk_period 3125
set tree_latency 250
set input_max [expr {0.25 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]

# A unit's outputs must hold their data at least as long after the io_clock edge as the inputs of
# the units they drive assume, because neither side checks the other. Both minimum delays are
# therefore taken from this one figure.
set port_hold 50

create_clock -name core_clock -period $clk_period [get_ports i_clk]
set_clock_latency $tree_latency [get_clocks core_clock]

# ports face flops of other units on their own branches of the clock tree, so the port delays
# are referenced to a virtual clock whose estimated insertion delay is a source latency, which
# stays in place when the flow propagates the clocks after CTS
create_clock -name io_clock -period $clk_period

# The source latency of io_clock follows the insertion delay of the unit's own clock tree at each
# corner, the mean clock arrival at its flops and macros in the routed layout (tree_wc_mean and
# tree_bc_mean of wdw_final.rpt, written by make pnr-<unit>). A unit without a figure for a
# corner keeps the 250 ps estimate there.
#   dma   slow corner 265.5 ps, fast corner 149.6 ps (make pnr-dma)
#   lane  slow corner 280.5 ps, fast corner 160.8 ps (make pnr-lane)
#   ring_seg  slow corner 150.7 ps, fast corner 82.7 ps (make pnr-ring_seg)
#   sched slow corner 335.9 ps, fast corner 193.1 ps (make pnr-sched)
set io_latency [dict create WC $tree_latency BC $tree_latency]
switch -- $::env(WDW_BLOCK) {
  dma {
    dict set io_latency WC 265.5
    dict set io_latency BC 149.6
  }
  lane {
    dict set io_latency WC 280.5
    dict set io_latency BC 160.8
  }
  ring_seg {
    dict set io_latency WC 150.7
    dict set io_latency BC 82.7
  }
  sched {
    dict set io_latency WC 335.9
    dict set io_latency BC 193.1
  }
}

# OpenSTA applies one set of constraints to both corners, and the -min and -max of
# set_clock_latency pick the early and late clock path rather than the hold and setup check.
# Every flow step therefore takes the slow corner's figure, and syn/sta.tcl sets the figure of
# each corner before it times that corner.
proc set_io_latency {corner} {
  set_clock_latency -source [dict get $::io_latency $corner] [get_clocks io_clock]
}
set_io_latency WC

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock io_clock $inputs
set_input_delay -min $port_hold -clock io_clock $inputs
set_output_delay -max $output_max -clock io_clock $outputs
set_output_delay -min [expr {-$port_hold}] -clock io_clock $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
