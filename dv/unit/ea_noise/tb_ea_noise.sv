module tb_ea_noise;

  tb_ea_dd u_tb ();

endmodule
