module kb_cdc_chk #(
    parameter int W = 32
) (
    input logic src_clk,
    input logic src_xrst_n,
    input logic src_go,
    input logic src_busy,
    input logic src_done,
    input logic src_req_q,
    input logic [W-1:0] src_hold_q,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_xrst_n,
    input logic dst_new,
    input logic dst_valid,
    input logic [W-1:0] dst_data
);

  // a new request only when the last one is acknowledged
  a_start_idle :
  assert property (@(posedge src_clk) disable iff (!src_xrst_n) src_go |-> !src_busy);

  // the completion pulse never shares a cycle with a new start
  a_done_busy :
  assert property (@(posedge src_clk) disable iff (!src_xrst_n) src_done |-> src_busy);

  // the request toggle and its data stay put while a transfer is in flight
  a_req_held :
  assert property (@(posedge src_clk) disable iff (!src_xrst_n)
      !src_go |=> (src_req_q == $past(src_req_q)));

  a_hold_stable :
  assert property (@(posedge src_clk) disable iff (!src_xrst_n)
      !src_go |=> (src_hold_q == $past(src_hold_q)));

  // delivery is a single-cycle pulse and the data only moves on a new request
  a_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid);

  a_data_moves_on_request :
  assert property (@(posedge dst_clk) disable iff (!dst_xrst_n)
      !dst_new |=> (dst_data == $past(dst_data)));

endmodule

bind kb_bundle_cdc kb_cdc_chk #(
    .W(W)
) u_cdc_chk (
    .src_clk(src_clk),
    .src_xrst_n(src_xrst_n),
    .src_go(src_go),
    .src_busy(src_busy),
    .src_done(src_done),
    .src_req_q(src_req_q),
    .src_hold_q(src_hold_q),
    .dst_clk(dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_xrst_n(dst_xrst_n),
    .dst_new(dst_new),
    .dst_valid(dst_valid),
    .dst_data(dst_data)
);
