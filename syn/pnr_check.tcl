# Sourced once the final layout is loaded with its extracted parasitics.
set failures {}

# TIMING
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    set slack [worst_slack -$side -corner $corner]
    puts [format "check %s %s slack %.2f" $corner $side $slack]
    if {$slack < 0} {
      lappend failures "$corner $side slack $slack"
      report_checks -path_delay $side -corner $corner -group_path_count 3 -fields {slew cap fanout}
    }
  }
}

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "check unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# The router writes one "violation type" entry for each fault it leaves.
set report [open $::env(REPORTS_DIR)/5_route_drc.rpt r]
set violations [regexp -all -line {^\s*violation type} [read $report]]
close $report
puts "check router violations $violations"
if {$violations > 0} {
  lappend failures "$violations router violations"
}

if {[llength $failures] > 0} {
  puts "check FAILED: [join $failures {, }]"
  exit 1
}
puts "check passed"
