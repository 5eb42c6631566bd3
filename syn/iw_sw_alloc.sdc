# Allocator constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers in the ports, transmit links, crossbar and register file
# The first iteration reads the window requests with no register in between.
set_input_delay -clock i_clk -max [expr {$register_delay + $crossing_delay}] [get_ports {i_slot_gen i_credit i_replay_room i_port_rst i_stage_occ i_port_cfg}]

# Window requests and live flags, through the port reset's gate
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports {i_req i_slot_live}]

# Output ready, decoded from the transmit link's state
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_out_ready]

# Link up, through the top level's gating
set_input_delay -clock i_clk -max [expr {$port_delay_max + $gating_delay}] [get_ports i_link_up]

# Outputs that the ports read as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_commit o_start o_charge o_refund o_out_avail}]
