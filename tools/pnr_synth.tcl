# ==============================================================================
# pnr_synth.tcl : gatesyn script, one layout run at the slow corner
# ==============================================================================

# Arguments from pnr.mk
lassign $argv top file_list sdc_file out_dir threads

source tools/syn_sources.tcl

# The flow's platform bars these cells from placement
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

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

read_sdc $sdc_file

synthesize -stages $out_dir/stages

# ==============================================================================
# Reports
# ==============================================================================

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks > $out_dir/checks.txt

write_netlist $out_dir/$top.v
