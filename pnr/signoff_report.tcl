# worst slack per corner, routing state, router DRC count, cells and area, one "key value" pair a line
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

proc worst_slack_of {corner min_max} {
  with_output_to_variable report {
    report_checks -path_delay $min_max -corner $corner -format slack_only -digits 3
  }
  set worst ""
  foreach line [split $report "\n"] {
    if {[regexp {^\s*(\S+)\s+(-?[0-9]+\.[0-9]+)\s*$} $line -> group slack]} {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst eq ""} {
    error "no slack for $min_max at $corner in: $report"
  }
  return $worst
}

foreach corner $::env(CORNERS) {
  puts $signoff "setup_slack_$corner [worst_slack_of $corner max]"
  puts $signoff "hold_slack_$corner [worst_slack_of $corner min]"
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  set wire [$net getWire]
  if {$wire eq "NULL" || $wire eq ""} {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"

# the router's own check on the filled layout
with_output_to_variable drc_log {
  drt::check_drc -output_file $::env(REPORTS_DIR)/6_signoff_drc.rpt
}
puts $drc_log
if {![regexp {check_drc: ([0-9]+) violations} $drc_log -> violations]} {
  error "no violation count from the router's check"
}
puts $signoff "drc_violations $violations"

set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts $signoff "cells $cells"
puts $signoff [format "area_um2 %.1f" [expr {$area / $dbu / $dbu}]]
close $signoff

# failing paths for the unit's designer
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 -slack_max 0 -format end \
    > $::env(REPORTS_DIR)/6_signoff_setup_$corner.rpt
  report_checks -path_delay max -corner $corner -slack_max 0 -fields {fanout} \
    >> $::env(REPORTS_DIR)/6_signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -slack_max 0 -format end \
    > $::env(REPORTS_DIR)/6_signoff_hold_$corner.rpt
  report_checks -path_delay min -corner $corner -slack_max 0 -fields {fanout} \
    >> $::env(REPORTS_DIR)/6_signoff_hold_$corner.rpt
}
