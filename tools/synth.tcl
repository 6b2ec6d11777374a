# ==============================================================================
# synth.tcl : gatesyn script, full design at the slow corner
# ==============================================================================

# Arguments from synth.mk, the unit list only for a unit synthesized alone
lassign $argv top file_list sdc_file out_dir threads unit_list

# ==============================================================================
# Kit
# ==============================================================================

set kit      $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner   slow_1p08V_125C
set macros {
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_1024x8_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist
}

read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
foreach macro $macros {
  read_liberty $kit/sg13g2_sram/lib/${macro}_$corner.lib
}

read_lef -tech $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef $kit/sg13g2_sram/lef/$macro.lef
}

# ==============================================================================
# Sources
# ==============================================================================

# File lists hold sources, nested -f lists and -G parameters
set parameters [dict create]

proc read_file_list {path} {
  global parameters
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested
    } elseif {[regexp {^-G(\S+)=(\S+)$} $line -> name value]} {
      read_rtl -parameter $name=$value
      dict set parameters $name $value
    } elseif {[regexp {^-} $line] || [regexp {^\+} $line]} {
      error "file list $path: option not handled: $line"
    } else {
      read_rtl $line
    }
  }
}

read_rtl -top $top
read_file_list $file_list

# ==============================================================================
# Synthesis
# ==============================================================================

set_thread_count $threads
set_reset_inputs rst_n

set dwk_before_placement 1
read_sdc $sdc_file

synthesize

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
  lappend units u_trk u_acq u_tm u_regs
}

report_results > $out_dir/results.txt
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
    report_checks -to $ends >> $paths
  }
}
set handle [open $paths a]
puts $handle "== unit outputs"
close $handle
report_checks -to [all_outputs] >> $paths

write_netlist $out_dir/$top.v
