# Allocator constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs driven by registers in the windows, ports, transmit links and crossbar
# The first iteration reads the window requests with no register in between.
set_input_delay -clock i_clk -max $register_delay $data_inputs

# Outputs that the ports read as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_commit o_start o_charge o_refund o_out_avail}]
