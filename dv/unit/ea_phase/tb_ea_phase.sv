module tb_ea_phase;

  // same bench and bounds as the cma test, on the stimulus of this test
  tb_ea_cma u_bench ();

endmodule
