// Ordering window testbench on the base build
module tb_order_window_base;

  tb_order_window #(
      .ADAPTIVE_EN(0),
      .NAME       ("order_window_base")
  ) u_test ();

endmodule
