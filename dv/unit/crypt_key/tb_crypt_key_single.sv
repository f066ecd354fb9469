module tb_crypt_key_single;

  // the x64 build's single stack
  tb_crypt_key #(.STACKS(1)) u_tb ();

endmodule
