# Crossbar constraints

source [file join [file dirname [info script]] iw_switch.sdc]

# Staging FIFO pop, late from the port's transmit link
set_input_delay -clock i_clk -max [expr {$clock_period - $staging_pop_delay}] [get_ports i_col_pop]
