# ==============================================================================
# synth.tcl : gatesyn script, full design at the slow corner
# ==============================================================================

# Arguments from synth.mk, the unit list only for a unit synthesized alone
lassign $argv top file_list sdc_file out_dir threads unit_list

source tools/syn_sources.tcl

read_rtl -top $top
read_file_list $file_list

# ==============================================================================
# Synthesis
# ==============================================================================

set_thread_count $threads
set_reset_inputs rst_n

read_sdc $sdc_file

# Build for speed, because the wire loads of the reports below are heavier
# than those of the layout estimate that a build for the clock stops at. The
# goal frees the period, so every report is timed at the clock of the
# constraints (-as_given).
synthesize -goal speed

# ==============================================================================
# Reports
# ==============================================================================

# Units by the hierarchical name of their instance
if {$unit_list ne ""} {
  set units $unit_list
} else {
  set units {u_fe}
  for {set band 0} {$band < [dict get $parameters NUM_BANDS]} {incr band} {
    foreach part {u_nco u_code u_corr} {
      lappend units "g_band\[$band\].u_band.$part"
    }
  }
  lappend units u_trk u_acq u_tm u_regs u_reset
}

report_results > $out_dir/results.txt
report_worst_slack -as_given -digits 4 > $out_dir/slacks.txt
report_tns -as_given -digits 4 >> $out_dir/slacks.txt
report_cell_usage > $out_dir/cells.txt

# Worst path ending in each unit, then at the outputs
set paths $out_dir/unit_paths.txt
close [open $paths w]
foreach unit $units {
  set handle [open $paths a]
  puts $handle "== unit $unit"
  close $handle
  set ends [get_cells -quiet $unit.*]
  if {[llength $ends] > 0} {
    report_checks -as_given -to $ends >> $paths
  }
}

# Worst path from the reset tree into the units
set tree [get_cells -quiet u_reset.*]
if {[llength $tree] > 0} {
  set handle [open $paths a]
  puts $handle "== unit reset"
  close $handle
  report_checks -as_given -from $tree >> $paths
}

set handle [open $paths a]
puts $handle "== unit outputs"
close $handle
report_checks -as_given -to [all_outputs] >> $paths

# Worst path of the whole design, so that a path ending outside every unit
# is reported too
set handle [open $paths a]
puts $handle "== unit design"
close $handle
report_checks -as_given >> $paths

write_netlist $out_dir/$top.v
