module tb_l16;

  tb #(
    .Fr1(1'b1),
    .L16(1'b1)
  ) u_tb ();

endmodule
