module tb_ea_qam;

  tb_ea_dd #(.FORMAT(1)) u_tb ();

endmodule
