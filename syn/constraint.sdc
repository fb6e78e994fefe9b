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

# The flow loads these constraints as the slow corner. syn/corners.tcl copies them into one mode
# per corner, each with its own io_clock latency.
source [file join [file dirname $::env(SDC_FILE)] io_latency.tcl]
set_clock_latency -source [dict get $io_latency WC] [get_clocks io_clock]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -max $input_max -clock io_clock $inputs
set_input_delay -min $port_hold -clock io_clock $inputs
set_output_delay -max $output_max -clock io_clock $outputs
set_output_delay -min [expr {-$port_hold}] -clock io_clock $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
