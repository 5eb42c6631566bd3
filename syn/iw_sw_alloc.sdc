# Allocator constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Outputs that the ports read as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_charge o_refund}]
