module kb_dm_llr_checker #(
    parameter int LLRS  = 384,
    parameter int LLR_W = 8
) (
    input logic clk,
    input logic [LLRS-1:0] llr_used,
    input logic [LLRS*LLR_W-1:0] llr
);

  // kb_dm_llr_lane has no reset, so the check starts after its first clock
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  for (genvar k = 0; k < LLRS; k++) begin : g_llr
    used_llr_never_zero :
    assert property (@(posedge clk) started && $past(llr_used[k]) |-> llr[k*LLR_W+:LLR_W] != '0);

    unused_llr_zero :
    assert property (@(posedge clk) started && !$past(llr_used[k]) |-> llr[k*LLR_W+:LLR_W] == '0);
  end

endmodule

bind kb_dm_llr_lane kb_dm_llr_checker #(
    .LLRS (12),
    .LLR_W(LLR_W)
) u_checker (
    .clk(clk),
    .llr_used(llr_used),
    .llr(llr)
);
