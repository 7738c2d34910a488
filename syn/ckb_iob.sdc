# CLOCK
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard-cell libraries, which are read first.
set clock_period 1739.0
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# NEIGHBOURS' CLOCK
# The blocks on our ports sit at the end of a clock tree of their own, so the port budgets count
# from a virtual clock whose source latency stands for such a tree. Ours is 351 to 397 ps at the
# slow corner on the one-port layout and 379 to 444 ps on the four-port one. Counted from the ideal
# clock at the port, every input would need some 300 ps of hold buffers.
# One value serves both builds and both corners. The tree is about 200 ps at the fast corner,
# where 380 ps left outputs 9 ps short of hold, so the value sits below the slow corner's trees and
# the inputs take a few hold buffers there.
set tree_insertion 340.0
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_insertion [get_clocks clk_ports]

# Until the tree is built clk_i is ideal. Giving it the same latency keeps the port paths of
# synthesis and placement as they will be once the tree is in, and the propagated clock replaces
# it from clock tree synthesis on.
set_clock_latency $tree_insertion [get_clocks clk_i]

# PORT BUDGETS
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

set input_ports [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_ports $input_ports
set_input_delay -min $input_delay_min -clock clk_ports $input_ports
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 3.9 [all_outputs]

# RESET
# The reset port is asynchronous to clk_i. Apart from the output gates below,
# it reaches clear pins only: those of the reset synchronizer's two registers
# directly, and through the synchronizer's output gate, which ands it with the
# second register, the clear pin of every other register. The reset so asserts
# at once and releases two edges after the port rises, from the synchronizer's
# register, so the arcs from the port are not timed. The exception names the
# clear pins, not every register cell, because synthesis builds the
# register-to-register paths of the four-port variant far slower when every
# register is named as an end point.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]

# The reset port also gates every ready, valid, credit and link handshake
# output directly, so that they are low while it is low. These arcs are timed
# as port-to-port paths within the port budgets, like any other path from an
# input to an output.

# The asynchronous reset tree behind the synchronizer is a false path before
# placement, because it is unbuffered until layout builds it and its timing
# would only measure the missing buffers. Layout removes this exception once
# placement has buffered the tree, so recovery and removal are timed from
# clock tree synthesis on.
set_false_path -to [all_registers -async_pins]
