# Kept modules get no new ports in layout, so each can be proved against its own RTL.
# The setting is stored in the design and holds for every later step.
set_opt_config -keep_module_ports 1
report_opt_config
