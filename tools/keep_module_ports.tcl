# units keep the ports of their text, so that each can be proved against its own RTL
# the setting is stored in the database, so every later step keeps it
if {$::env(OPENROAD_HIERARCHICAL)} {
  # leaf pins of a net and of the nets inside the units and submodules it enters
  proc unit_net_pins {net {seen {}}} {
    set pins {}
    lappend seen [get_full_name $net]
    foreach pin [get_pins -quiet -of_objects $net] {
      if {![get_property $pin is_hierarchical]} {
        lappend pins $pin
        continue
      }
      set inside [get_nets -quiet [get_full_name $pin]]
      if {$inside eq "" || [get_full_name $inside] in $seen} {
        continue
      }
      lappend pins {*}[unit_net_pins $inside $seen]
    }
    return $pins
  }

  # keep the driver of a signal that crosses a unit port and is read nowhere,
  # because eliminate_dead_logic in the floorplan step would leave the port
  # undriven, and the unit proofs cannot compare it
  set kept 0
  set seen [dict create]
  foreach unit [get_cells -quiet -filter "is_hierarchical == 1"] {
    foreach port_pin [get_pins -quiet -of_objects $unit] {
      set net [get_nets -quiet -of_objects $port_pin]
      if {$net eq "" || [dict exists $seen [get_full_name $net]]} {
        continue
      }
      dict set seen [get_full_name $net] 1
      if {[llength [get_ports -quiet -of_objects $net]] > 0} {
        continue
      }
      set pins [unit_net_pins $net]
      set loads 0
      foreach pin $pins {
        if {[get_property $pin direction] eq "input"} {
          incr loads
        }
      }
      if {$loads > 0} {
        continue
      }
      foreach pin $pins {
        set_dont_touch [get_cells -of_objects $pin]
        incr kept
      }
    }
  }
  puts "kept $kept drivers of unit port signals that nothing reads"

  # buffer the outputs first, because under the setting buffer_ports refuses an
  # output whose net reaches into a unit (RSZ-9911) and hold repair cannot pad it
  buffer_ports -outputs
}
set_opt_config -keep_module_ports 1
