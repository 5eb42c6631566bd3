[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --ignore-assertions iw_fifo.sv formal_fifo.sv formal_fifo_checks.sv --top formal_fifo -G DEPTH=3 -G WIDTH=3 --blackboxed-module formal_fifo_checks
depth4: read_slang --ignore-assertions iw_fifo.sv formal_fifo.sv formal_fifo_checks.sv --top formal_fifo -G DEPTH=4 -G WIDTH=3 --blackboxed-module formal_fifo_checks
delete =formal_fifo_checks
depth3: read_slang formal_fifo_checks.sv --top formal_fifo_checks -G DEPTH=3 -G WIDTH=3
depth4: read_slang formal_fifo_checks.sv --top formal_fifo_checks -G DEPTH=4 -G WIDTH=3
setparam -unset DEPTH -unset WIDTH formal_fifo/u_checks
hierarchy -check -top formal_fifo
prep -top formal_fifo
memory_map

[files]
rtl/iw_fifo.sv
dv/formal/formal_fifo.sv
dv/formal/formal_fifo_checks.sv
