# units keep the ports of their text, so that each can be proved against its own RTL
# The setting is stored in the database, so every later step keeps it. Outputs
# are buffered first, because under the setting buffer_ports refuses an output
# whose net reaches into a unit (RSZ-9911), and hold repair then cannot pad it.
if {$::env(OPENROAD_HIERARCHICAL)} {
  buffer_ports -outputs
}
set_opt_config -keep_module_ports 1
