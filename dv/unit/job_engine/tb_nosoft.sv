module tb_nosoft;

  tb #(.Soft(1'b0)) u_tb ();

endmodule
