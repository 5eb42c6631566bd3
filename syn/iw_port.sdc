# Port constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers of other units
set_input_delay -clock i_clk -max [expr {$register_delay + $crossing_delay}] [get_ports {i_charge i_refund i_mtx_valid i_mtx_data i_mtx_bytes}]

# Configuration
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_cfg]

# Link up, through the top level's gating
set_input_delay -clock i_clk -max [expr {$port_delay_max + $gating_delay}] [get_ports i_link_up]

# Staging FIFO pop
set_output_delay -clock i_clk -max [expr {$staging_pop_delay + $crossing_delay}] [get_ports o_st_pop]
