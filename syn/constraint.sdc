set clk_period 3125
set io_max [expr {0.25 * $clk_period}]
set input_min 50
set output_min -20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# every port faces another unit's flops inside wdw_top
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock $outputs

# a negative minimum output delay keeps 20 ps of hold margin for the capturing flop
set_output_delay -min $output_min -clock core_clock $outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
