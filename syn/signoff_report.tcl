# SIGN-OFF REPORT
# The flow's own reports give the worst slack over both corners together, so
# setup and hold are written here once per corner, on the extracted wires.
set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]
close $report

# Hooks run inside a proc of the flow, so the file is passed along.
proc report_section {file title} {
  set report [open $file a]
  puts $report "\n### $title"
  close $report
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_section $report_file "$check $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} >> $report_file
    report_section $report_file "$check endpoints $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 20 \
      -format end >> $report_file
  }
}

# The reset alone, since it reaches every flop from one port
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_section $report_file "reset $check $corner"
    report_checks -from [get_ports rst_n] -path_delay $delay -corner $corner \
      -group_path_count 1 -format full_clock_expanded >> $report_file
  }
}

report_section $report_file "area"
report_design_area >> $report_file

report_section $report_file "cells"
report_cell_usage >> $report_file

# Nets with two or more pins and no wire at all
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
report_section $report_file "routing"
set report [open $report_file a]
puts $report "unrouted nets $unrouted"
close $report
