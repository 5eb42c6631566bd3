# Port constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers of other units
# The allocator's charges, commits, starts and output state, the monitor's
# time base and drain flags, and the register file's port reset, port
# settings and management beats.
set_input_delay -clock i_clk -max [expr {$register_delay + $crossing_delay}] [get_ports {i_charge i_refund i_commit i_out_avail i_start i_time i_drain i_port_rst i_port_cfg i_own_cfg i_mtx_valid i_mtx_data i_mtx_bytes}]

# Configuration
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_cfg]

# Link up, through the top level's gating
set_input_delay -clock i_clk -max [expr {$port_delay_max + $gating_delay}] [get_ports i_link_up]

# Staging FIFO pop
set_output_delay -clock i_clk -max [expr {$staging_pop_delay + $crossing_delay}] [get_ports o_st_pop]

# Window outputs that the allocator reads as registers
# The requests and live flags pass the port reset's gate on the way out.
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports o_slot_gen]
set_output_delay -clock i_clk -max [expr {$clock_period - $register_logic_delay}] [get_ports {o_req o_slot_live}]
