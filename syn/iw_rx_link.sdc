# Receive link layer constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers in the port
set_input_delay -clock i_clk -max $register_delay [get_ports i_port_rst]

# Link state, decoded from the transmit link's registers
set_input_delay -clock i_clk -max $register_logic_delay [get_ports {i_link_state i_link_confirm i_link_restart}]

# Configuration
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_cfg]

# Link up, through the top level's gating
set_input_delay -clock i_clk -max [expr {$port_delay_max + $gating_delay}] [get_ports i_link_up]

# Outputs that the transmit link reads as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_ctl_valid o_ctl o_ack_lsn o_nak_req o_nak_lsn}]
