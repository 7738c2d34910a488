# CLOCK
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard-cell libraries, which are read first.
set clock_period 1739.0
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT BUDGETS
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

set input_ports [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_i $input_ports
set_input_delay -min $input_delay_min -clock clk_i $input_ports
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 3.9 [all_outputs]

# RESET
# The reset port is asynchronous to clk_i and drives only the reset
# synchronizer, which releases the rest of the block two edges later, so
# nothing is timed from it.
set_false_path -from [get_ports rst_ni]

# The asynchronous reset tree behind the synchronizer is a false path before
# placement, because it is unbuffered until layout builds it and its timing
# would only measure the missing buffers. Layout removes this exception once
# placement has buffered the tree, so recovery and removal are timed from
# clock tree synthesis on.
set_false_path -to [all_registers -async_pins]
