# ==============================================================================
# dwk_acq.sdc : timing constraints of dwk_acq synthesized alone
# ==============================================================================

# ==============================================================================
# Clock
# ==============================================================================

# 92.07 MHz, nine times the 10.23 MHz chip rate
set clock_period 10.861

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

# ==============================================================================
# Port budgets
# ==============================================================================

# The unit's ports face registers of the neighbouring units, so half the
# period is given to the logic on either side
set unit_delay [expr {$clock_period / 2.0}]

set_input_delay  -clock clk -max $unit_delay [all_inputs -no_clocks]
set_input_delay  -clock clk -min 0.30        [all_inputs -no_clocks]

# rst_n comes from a register of the reset tree through its voter alone, so
# it takes the delay of one launch and one gate, not half the period
set reset_delay 1.00
set_input_delay  -clock clk -max $reset_delay [get_ports rst_n]

set_output_delay -clock clk -max $unit_delay [all_outputs]
set_output_delay -clock clk -min -0.20       [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]
