# ==============================================================================
# syn_sources.tcl : gatesyn kit and file-list reading, shared by both scripts
# ==============================================================================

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
    } elseif {[regexp {^[-+]} $line]} {
      error "file list $path: option not handled: $line"
    } else {
      read_rtl $line
    }
  }
}

