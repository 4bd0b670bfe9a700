module kb_cdeq_pipe_chk #(
    parameter int MAX_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic sat
);

  int unsigned depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) depth <= 0;
    else depth <= depth + in_valid - out_valid;
  end

  // a fixed pipeline: every block out was a block in, and none is held back
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> depth > 0 || in_valid);

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) depth <= MAX_DEPTH);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, sat}));

endmodule

bind kb_eq kb_cdeq_pipe_chk u_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cd_valid),
    .out_valid(eq_valid),
    .sat(eq_sat)
);

bind kb_cd_mult kb_cdeq_pipe_chk #(
    .MAX_DEPTH(2)
) u_mult_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .sat(out_sat)
);
