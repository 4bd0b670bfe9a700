`timescale 1ns / 1ps
module tb_tr_slope_large;
  tb_tr_slope #(.S(128)) u_bench ();
endmodule
