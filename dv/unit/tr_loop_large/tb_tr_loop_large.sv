`timescale 1ns / 1ps
module tb_tr_loop_large;
  tb_tr_loop #(
      .S(128)
  ) u_bench ();
endmodule
