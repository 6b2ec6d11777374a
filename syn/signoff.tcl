# ==============================================================================
# signoff.tcl : routed figures and slack at both corners
# ==============================================================================

set signoff_file $::env(REPORTS_DIR)/6_signoff.txt
set handle [open $signoff_file w]

# ==============================================================================
# Cells and area
# ==============================================================================

set block [ord::get_db_block]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $handle "cells $cells"
puts $handle "macros $macros"
close $handle

report_design_area >> $signoff_file

# ==============================================================================
# Routing
# ==============================================================================

# A signal net with two or more pins and no wire is open
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
  }
}
set handle [open $signoff_file a]
puts $handle "open nets $open_nets"
close $handle

# ==============================================================================
# Design rules of the filled layout
# ==============================================================================

set handle [open $signoff_file a]
puts $handle "drc report 6_drc.rpt"
close $handle
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# ==============================================================================
# Slack per corner
# ==============================================================================

foreach corner [sta::corners] {
  set name [$corner name]
  foreach {check delay} {setup max hold min} {
    set handle [open $signoff_file a]
    puts $handle "$check $name"
    close $handle
    report_checks -path_delay $delay -corner $name -format slack_only -digits 3 >> $signoff_file
  }
}

# ==============================================================================
# Constraint gaps
# ==============================================================================

# Every port has a min and a max delay, and every register a clock. Any line
# below the header is a gap.
set handle [open $signoff_file a]
puts $handle "constraint gaps"
close $handle
check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops >> $signoff_file
