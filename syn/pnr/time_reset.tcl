# Placement has buffered the reset net by now, so drop the false paths that
# kept the unbuffered tree out of timing and let clock tree synthesis and the
# repairs after it see recovery and removal.
unset_path_exceptions -from [get_ports rst_ni]
unset_path_exceptions -to [all_registers -async_pins]
