# vrx_top and its units at 600 MHz, times in ps
set clk_period 1667

create_clock -name core_clock -period $clk_period [get_ports clk]

# The AXI and APB ports are taken to be registered on the far side. We give
# them 30 % of the cycle for setup and a small hold margin. In a unit layout
# the same budget stands for the logic of the neighbouring unit.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 50
set output_min_delay -50

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $io_max_delay $data_inputs
set_input_delay -clock core_clock -min $input_min_delay $data_inputs
set_output_delay -clock core_clock -max $io_max_delay [all_outputs]
set_output_delay -clock core_clock -min $output_min_delay [all_outputs]
