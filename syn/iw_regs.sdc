# Register file constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Outputs that the ports read as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_mtx_valid o_mtx_data o_mtx_bytes}]
set_output_delay -clock i_clk -max [expr {$clock_period - $register_logic_delay}] [get_ports o_cfg]
