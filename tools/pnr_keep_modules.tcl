# Kept modules keep their ports through layout, so the routed netlist has the units of the netlist
# that is proved against the RTL. The setting is stored in the design, so every later step keeps
# to it.
set_opt_config -keep_module_ports 1
report_opt_config
