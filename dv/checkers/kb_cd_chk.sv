module kb_cd_chk #(
    parameter int BANK_W = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic change,
    input logic swap,
    input logic rot_valid,
    input logic out_valid,
    input logic accept,
    input logic [7:0] flight,
    input logic [BANK_W-1:0] live,
    input logic ready,
    input logic loaded
);

  // live bank moves only as a whole, on a swap
  a_live_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !swap |=> $stable(live));

  a_ready_rise :
  assert property (@(posedge clk) disable iff (!rst_n) !ready ##1 ready |-> $past(swap));

  a_change_clears :
  assert property (@(posedge clk) disable iff (!rst_n) change |=> !ready);

  a_ready_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> loaded);

  // every rotator result belongs to an issued bin
  a_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (flight != 0) || rot_valid);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight < 8'd64);

  a_accept_issued :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> out_valid);

endmodule

bind kb_cd_coef kb_cd_chk #(
    .BANK_W(BANK_W)
) u_cd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .change(cd_coef_change),
    .swap(cd_coef_swap),
    .rot_valid(cd_coef_rot_valid),
    .out_valid(cd_coef_out_valid),
    .accept(cd_coef_accept),
    .flight(cd_coef_flight),
    .live(coef_live),
    .ready(coef_ready),
    .loaded(coef_loaded)
);
