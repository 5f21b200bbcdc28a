# times in picoseconds, the unit of the ASAP7 cell libraries
set clock_period 2500
set port_delay_max 500
set port_delay_min 50

create_clock -name core_clock -period $clock_period [get_ports clk]

# port delays, where the negative minimum at the outputs is the receiver's hold time
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max $port_delay_max $data_inputs
set_input_delay -clock core_clock -min $port_delay_min $data_inputs
set_output_delay -clock core_clock -max $port_delay_max [all_outputs]
set_output_delay -clock core_clock -min [expr {-$port_delay_min}] [all_outputs]

# The reset tree has no buffers before placement, so only data pins are timed
# here. Layout must lift this exception once the tree is buffered.
set_false_path -to [all_registers -async_pins]
