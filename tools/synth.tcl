set top ""
set file_list ""
set netlist ""
set sdc ""
set paths_file ""
set stages ""
set threads 1
set defines {}
set libs {}
set lefs {}
set kept_modules {}
set provable 0

foreach {option value} $argv {
  switch -- $option {
    -top { set top $value }
    -f { set file_list $value }
    -o { set netlist $value }
    -sdc { set sdc $value }
    -paths { set paths_file $value }
    -stages { set stages $value }
    -threads { set threads $value }
    -define { lappend defines $value }
    -lib { lappend libs $value }
    -lef { lappend lefs $value }
    -keep { lappend kept_modules $value }
    -provable { set provable $value }
    default { error "synth.tcl: unknown option $option" }
  }
}

foreach {name value} [list -top $top -f $file_list -o $netlist -sdc $sdc] {
  if {$value eq ""} {
    error "synth.tcl: $name is required"
  }
}

# file list, one level of +incdir+, +define+ and nested -f
proc list_words {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  return $words
}

proc add_list {path} {
  upvar #0 sources sources includes includes defines defines
  set words [list_words $path]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      add_list [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
add_list $file_list

set report_base [file rootname $netlist]

# libraries, cells first so that they set the units
set_thread_count $threads
read_liberty $libs
read_lef $lefs

set read_options {}
foreach folder $includes {
  lappend read_options -include $folder
}
foreach define $defines {
  lappend read_options -define $define
}
set_design_rules -same_polarity

# units keep the names and ports of the text, each built in its place
if {[llength $kept_modules] > 0} {
  set_keep_hierarchy -in_place {*}$kept_modules
}
read_rtl -top $top {*}$read_options $sources
read_sdc $sdc

set synth_options [list -removed $report_base.removed]
if {$provable} {
  lappend synth_options -provable
}
if {$stages ne ""} {
  lappend synth_options -stages $stages
}
synthesize {*}$synth_options

write_netlist $netlist
report_cell_usage > $report_base.stat
report_memories > $report_base.memories
report_results > $report_base.results
report_estimate -path_count 4 > $report_base.estimate
report_checks -path_count 10 -format end > $report_base.worst
report_checks -path_count 10 > $report_base.timing
report_check_types > $report_base.limits

# named path groups of the design, each as {name from through to}
proc path_objects {patterns} {
  set objects {}
  foreach pattern $patterns {
    if {[string match port:* $pattern]} {
      lappend objects {*}[get_ports [string range $pattern 5 end]]
    } else {
      lappend objects {*}[get_cells $pattern]
    }
  }
  return $objects
}

if {$paths_file ne ""} {
  source $paths_file
  set handle [open $report_base.groups w]
  close $handle
  foreach group $timing_paths {
    lassign $group name from through to
    set options {}
    if {$from ne ""} {
      lappend options -from [path_objects $from]
    }
    if {$through ne ""} {
      lappend options -through [get_pins $through]
    }
    if {$to ne ""} {
      lappend options -to [path_objects $to]
    }
    set handle [open $report_base.groups a]
    puts $handle "group $name"
    close $handle
    report_checks -path_count 3 {*}$options >> $report_base.groups
  }
}
