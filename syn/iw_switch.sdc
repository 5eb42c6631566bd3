# Iwate-SW core constraints

# Core clock, 450 MHz
set clock_period 2222
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port budget
# A signal that crosses a port has half the cycle on each side of it, and it
# never changes within 20 ps of the edge. The register that launches it covers
# the 20 ps with its clock-to-output time (about 35 ps at the fast corner).
set port_delay_max [expr {0.5 * $clock_period}]
set port_delay_min 20

# Unit boundary figures
# The unit files use these in place of the budget where the neighbour's side
# of a boundary is known. The layout estimate launches a register after the
# clock tree's latency (253 ps in the register file) but times a port against
# the edge there, so a registered output is given that latency, the
# register's clock-to-output time (about 100 ps for DFFHQNx1 at the slow
# corner), an inverter and a port buffer. The unit that reads it gets the
# latency back at its own registers. An output that a register drives through
# a short decode or a compare with a constant takes a few gates more. A signal
# that runs between two units of the switch, rather than inside one port, also
# crosses the die, and the crossing figure stands for that wire until layout
# gives one.
set register_delay 450
set register_logic_delay 600
set crossing_delay 250

# Link-up gating
# The top level ANDs i_link_up with the port's init flag and the fatal flag
# before a port sees it.
set gating_delay 60

# Staging pop
# A column's pop reaches the write enables of its staging FIFO, 8 x 1,045
# flops, because the FIFO takes a push into a full FIFO only beside a pop. The
# crossbar needs this long from the pop to those flops, so the port must send
# the pop this much before the edge.
set staging_pop_delay 650

# Inputs
# The reset is synchronous and reaches the registers only through their data
# pins, so i_rst_n is timed as data, with the same delays as every other input.
# No asynchronous set or clear pin is left out before placement, because the
# design has none.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max $port_delay_max $data_inputs
set_input_delay -clock i_clk -min $port_delay_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
# The negative minimum makes every output hold for 20 ps after the edge. The
# load is that of four small buffers.
set_output_delay -clock i_clk -max $port_delay_max [all_outputs]
set_output_delay -clock i_clk -min [expr {-$port_delay_min}] [all_outputs]
set_load 3.9 [all_outputs]

# Timing exceptions
# None. A false path, multicycle path or delay limit added here must carry its
# reason above it.
