# slack of each corner and routing state, one line per figure for the pass check
set signoff_report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $signoff_report [format "slack %s %s worst %.4f total %.4f" $corner $check $worst $total]
  }
}

# a signal net with two or more pins and no wire is unrouted
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff_report "nets $signal_nets unrouted $unrouted_nets"
close $signoff_report
