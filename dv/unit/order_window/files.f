rtl/iw_pkg.sv
rtl/iw_order_lane.sv
rtl/iw_order_window.sv
dv/unit/order_window/tb_order_window.sv
