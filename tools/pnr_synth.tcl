# ==============================================================================
# pnr_synth.tcl : gatesyn script, one layout run at the slow corner
# ==============================================================================

# Arguments from pnr.mk
lassign $argv top file_list sdc_file out_dir threads

# ==============================================================================
# Kit
# ==============================================================================

set kit    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner slow_1p08V_125C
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

# The flow's platform bars these cells from placement
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# ==============================================================================
# Sources
# ==============================================================================

proc read_file_list {path} {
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
    } elseif {[regexp {^[-+]} $line]} {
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
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}

# Registers keep the polarity of the RTL, so the proof pairs them
set_design_rules -same_polarity

set dwk_before_placement 1
read_sdc $sdc_file

synthesize -stages $out_dir/stages

# ==============================================================================
# Reports
# ==============================================================================

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks > $out_dir/checks.txt

write_netlist $out_dir/$top.v
