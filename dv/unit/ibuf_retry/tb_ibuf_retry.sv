// Input buffer testbench with retry
module tb_ibuf_retry;

  tb_ibuf #(
      .RETRY_EN(1),
      .NAME    ("ibuf_retry")
  ) u_tb ();

endmodule
