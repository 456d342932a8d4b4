module tb_fr1;

  tb #(.Fr1(1'b1)) u_tb ();

endmodule
