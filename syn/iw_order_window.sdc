# Ordering window constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Inputs from registers in the port
# The port's reset registers, the window's and the copies that gate its
# outputs, and the input buffer's slow-packet and bad-verdict registers.
set_input_delay -clock i_clk -max $register_delay [get_ports {i_port_rst i_offer_rst i_free_rst i_slow_valid i_slow_head i_bad_valid i_bad_seq i_bad_head}]

# Lane queue heads
# The buffer shows each head from its front FIFO registers, gated by the count
# and the retire check.
set_input_delay -clock i_clk -max $register_logic_delay [get_ports {i_q_valid i_q_desc}]

# Inputs from registers of other units
# The allocator's commit and output state, and the monitor's time base and
# drain flags.
set_input_delay -clock i_clk -max [expr {$register_delay + $crossing_delay}] [get_ports {i_commit i_out_avail i_time i_drain}]

# Configuration
set_input_delay -clock i_clk -max [expr {$register_logic_delay + $crossing_delay}] [get_ports i_cfg]

# Outputs that the allocator and the buffer read as registers
set_output_delay -clock i_clk -max [expr {$clock_period - $register_delay}] [get_ports {o_slot_gen o_free_head}]

# Registered outputs gated by the port reset
set_output_delay -clock i_clk -max [expr {$clock_period - $register_logic_delay}] [get_ports {o_req o_slot_live o_free_valid o_disc_evt}]
