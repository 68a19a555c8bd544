# Olifants-BPU timing constraints

# Define the core clock
set clk_period 2500
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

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
