# reset timed from the clock tree on
unset_path_exceptions -from [get_ports rst_n]

# clock entry of kept modules
# a buffer goes in at the clock port of every kept module, because otherwise the
# tree builder hangs the module's tree on a far leaf of its parent's tree, over
# a wire that the balance of the tree does not see
if {$::env(OPENROAD_HIERARCHICAL)} {
  set entry_cell sg13g2_buf_16
  set modules {}
  foreach cell [get_cells -quiet -hierarchical -filter "is_hierarchical == 1"] {
    if {[llength [get_pins -quiet [get_full_name $cell]/clk]] > 0} {
      lappend modules [get_full_name $cell]
    }
  }
  if {[llength $modules] == 0} {
    error "no kept module with a clock port"
  }

  set dbu [[ord::get_db_block] getDefUnits]
  set entries 0
  foreach module [lsort $modules] {
    set net [get_nets -quiet $module/clk]
    if {$net eq ""} {
      error "no clock net inside $module"
    }
    set loads {}
    set kept {}
    set x 0.0
    set y 0.0
    foreach pin [get_pins -quiet -of_objects $net -filter "is_hierarchical == 0"] {
      if {[get_property $pin direction] ne "input"} {
        error "[get_full_name $pin] drives the clock inside $module"
      }
      set inst [[sta::sta_to_db_pin $pin] getInst]
      lappend loads $pin
      if {[$inst isDoNotTouch]} {
        lappend kept $inst
      }
      set box [$inst getBBox]
      set x [expr {$x + [$box xCenter]}]
      set y [expr {$y + [$box yCenter]}]
    }

    # a module whose clock only passes on to its submodules keeps the net
    if {[llength $loads] == 0} {
      if {[llength [get_pins -quiet -of_objects $net -filter "is_hierarchical == 1"]] == 0} {
        error "the clock of $module reaches nothing"
      }
      continue
    }
    set x [expr {$x / [llength $loads] / $dbu}]
    set y [expr {$y / [llength $loads] / $dbu}]

    # the drivers kept for the unit proofs refuse a buffer before them, so their
    # dont_touch is lifted while the buffer goes in
    foreach inst $kept {
      $inst setDoNotTouch 0
    }
    set buffer [insert_buffer -buffer_cell $entry_cell -load_pins $loads -location [list $x $y] \
      -buffer_name clk_entry -net_name clk_entry]
    foreach inst $kept {
      $inst setDoNotTouch 1
    }
    incr entries [llength $loads]
    puts "clock entry [get_full_name $buffer] drives [llength $loads] clock pins of $module"
  }

  # every register and macro inside a kept module hangs on an entry
  set inside 0
  foreach pin [all_registers -clock_pins] {
    if {[string first / [[[sta::sta_to_db_pin $pin] getInst] getName]] >= 0} {
      incr inside
    }
  }
  if {$entries != $inside} {
    error "clock entries drive $entries of the $inside clock pins inside kept modules"
  }
}
