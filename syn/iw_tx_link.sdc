# Transmit link layer constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers in the port
# The port's reset register, the receive link's control registers and the
# input buffer's credit limit.
set_input_delay -clock i_clk -max $register_delay [get_ports {i_port_rst i_ctl_valid i_ctl i_ack_lsn i_nak_req i_nak_lsn i_limit}]

# Inputs from registers of other units
set_input_delay -clock i_clk -max [expr {$register_delay + $crossing_delay}] [get_ports {i_charge i_refund i_mtx_valid i_mtx_data i_mtx_bytes}]

# Configuration
# The registers clamp the control interval and the adaptive bits after their
# registers.
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_cfg]

# Link up, through the top level's gating
set_input_delay -clock i_clk -max [expr {$port_delay_max + $gating_delay}] [get_ports i_link_up]

# Staging FIFO
# The head beat comes through the crossbar's read multiplexer, which keeps the
# budget. The pop goes back to its count and read pointer in the same cycle.
set_output_delay -clock i_clk -max [expr {$staging_pop_delay + $crossing_delay}] [get_ports o_st_pop]

# Outputs that the receive link decodes from registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_logic_delay}] [get_ports {o_link_state o_link_confirm o_link_restart}]
