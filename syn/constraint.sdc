# Olifants-BPU timing constraints

# Define the core clock
set clk_period 2500
set clk_port [get_ports -quiet clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Define the gated clocks of a unit timed alone
# The clock gates sit in ol_bpu, so ol_sc_loop (loop_clk_i, sc_clk_i) and ol_lpbuf (clk_store_i)
# take gated copies of clk_i as ports. A unit run gives each such port a clock of the same period
# and phase, which is how the gated clock reaches the unit in the whole design before placement.
# These names are internal nets of ol_bpu, which times them through the gates from clk_i instead.
# ol_sc_loop has no clk_i port, so clk_i is then a virtual clock for its port delays.
foreach gated_clock {loop_clk_i sc_clk_i clk_store_i} {
  set gated_port [get_ports -quiet $gated_clock]
  if {[llength $gated_port] > 0} {
    create_clock -name $gated_clock -period $clk_period $gated_port
  }
}

# Set the clock uncertainty
# The blocks and their budgets take the same 20 ps for setup and 10 ps for hold.
set_clock_uncertainty -setup 20 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Set port delays
# Every port is timed against clk_i with a late share of 30% and an early share of 5% of the
# period. The reset rst_ni is timed as a data input like the others.
set port_delay_max [expr {0.30 * $clk_period}]
set port_delay_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_delay_max -clock clk_i $data_inputs
set_input_delay -min $port_delay_min -clock clk_i $data_inputs
set_output_delay -max $port_delay_max -clock clk_i [all_outputs]
set_output_delay -min $port_delay_min -clock clk_i [all_outputs]

# Set port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
