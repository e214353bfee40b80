# units keep the ports of their text, so that each can be proved against its own RTL
set_opt_config -keep_module_ports 1
