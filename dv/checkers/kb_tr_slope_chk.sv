module kb_tr_slope_chk (
    input logic clk,
    input logic rst_n,
    input logic slope_last,
    input logic signed [31:0] slope_re,
    input logic signed [31:0] slope_im
);

  // the outputs move only on the clock after the last group of a dump
  a_slope_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (slope_re != $past(
      slope_re
  ) || slope_im != $past(
      slope_im
  )) |-> $past(
      slope_last
  ));

  // zero out of reset
  a_slope_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> slope_re == 0 && slope_im == 0);

endmodule

bind kb_tr_slope kb_tr_slope_chk u_tr_slope_chk (
    .clk(clk),
    .rst_n(rst_n),
    .slope_last(slope_last),
    .slope_re(slope_re),
    .slope_im(slope_im)
);
