# Placement has buffered the reset tree by now, so drop the false path that
# kept it out of timing and let clock tree synthesis and the repairs after it
# see recovery and removal. The false path from the reset port to the clear
# pins is set again, because the unset may take it too.
# The port's arcs to the outputs stay timed.
unset_path_exceptions -to [all_registers -async_pins]
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
