module kb_cpr_slip_checker (
    input logic clk,
    input logic rst_n,
    input logic hit_x,
    input logic passed_x,
    input logic push_x,
    input logic full_x,
    input logic hit_y,
    input logic passed_y,
    input logic push_y,
    input logic full_y
);

  correction_in_time_x :
  assert property (@(posedge clk) disable iff (!rst_n) hit_x |-> !passed_x);

  correction_in_time_y :
  assert property (@(posedge clk) disable iff (!rst_n) hit_y |-> !passed_y);

  queue_has_room_x :
  assert property (@(posedge clk) disable iff (!rst_n) push_x |-> !full_x);

  queue_has_room_y :
  assert property (@(posedge clk) disable iff (!rst_n) push_y |-> !full_y);

endmodule

bind kb_cpr_slip_buf kb_cpr_slip_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hit_x(g_pol[0].hit),
    .passed_x(g_pol[0].passed),
    .push_x(g_pol[0].push),
    .full_x(g_pol[0].fifo_is_full),
    .hit_y(g_pol[1].hit),
    .passed_y(g_pol[1].passed),
    .push_y(g_pol[1].push),
    .full_y(g_pol[1].fifo_is_full)
);
