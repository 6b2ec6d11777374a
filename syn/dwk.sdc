# ==============================================================================
# dwk.sdc : timing constraints of dwk_top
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

# Delays outside the block in ns, measured from the clock edge at the source
#                              max     min
set front_end_input_delay  {  3.00    0.30 }
set apb_input_delay        {  3.00    0.30 }
set apb_output_delay       {  3.00   -0.20 }
set control_input_delay    {  3.00    0.30 }
set timing_output_delay    {  3.00   -0.20 }

set front_end_inputs [get_ports -quiet {fe_strobe* fe_i* fe_q*}]
set apb_inputs       [get_ports -quiet {paddr* psel penable pwrite pwdata* pstrb* pprot*}]
set apb_outputs      [get_ports -quiet {prdata* pready pslverr}]
set control_inputs   [get_ports -quiet {rst_n event_in}]
set timing_outputs   [get_ports -quiet {irq pps_out epoch_out}]

# A unit laid out alone has the budgets of the top-level ports on the ports
# to its neighbours. Paths that cross units are timed whole in synthesis of
# the full design.
set unit_input_delay       {  3.00    0.30 }
set unit_output_delay      {  3.00   -0.20 }

# A RAM wrapper laid out alone drives its read data into registers of the
# reader, through at most the lane multiplexer behind the snapshot RAM, so
# its read data keeps 1.00 ns outside the block.
set ram_read_output_delay  {  1.00   -0.20 }
set ram_read_outputs [get_ports -quiet {rdata*}]

proc set_port_budget {direction budget ports} {
  if {[llength $ports] == 0} {
    return
  }
  lassign $budget max_delay min_delay
  if {$direction eq "input"} {
    set_input_delay  -clock clk -max $max_delay $ports
    set_input_delay  -clock clk -min $min_delay $ports
  } else {
    set_output_delay -clock clk -max $max_delay $ports
    set_output_delay -clock clk -min $min_delay $ports
  }
}

# Unit ports first, then the budgets of the top-level ports replace theirs
set_port_budget input  $unit_input_delay      [all_inputs -no_clocks]
set_port_budget output $unit_output_delay     [all_outputs]
set_port_budget output $ram_read_output_delay $ram_read_outputs

set_port_budget input  $front_end_input_delay $front_end_inputs
set_port_budget input  $apb_input_delay       $apb_inputs
set_port_budget input  $control_input_delay   $control_inputs
set_port_budget output $apb_output_delay      $apb_outputs
set_port_budget output $timing_output_delay   $timing_outputs

# ==============================================================================
# Port electrical environment
# ==============================================================================

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# ==============================================================================
# Exceptions
# ==============================================================================

# event_in is asynchronous and goes straight into the synchronizer wrapper.
# Its first stage only has to settle, so no path from the port is timed.
set event_input [get_ports -quiet event_in]
if {[llength $event_input] > 0} {
  set_false_path -from $event_input
}
