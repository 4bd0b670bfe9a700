module kb_dm_pack_checker #(
    parameter int UNITS = 96,
    parameter int COUNT_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [COUNT_W-1:0] pack_fill,
    input logic pack_flush,
    input logic pack_emit,
    input logic pack_start,
    input logic [COUNT_W-1:0] pack_p2_units,
    input logic llr_valid,
    input logic llr_sof
);

  fill_below_word :
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill < UNITS);

  one_word_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_flush && pack_emit));

  flush_without_payload :
  assert property (@(posedge clk) disable iff (!rst_n) pack_start |-> pack_p2_units == 0);

  sof_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) llr_sof |-> llr_valid);

  quiet_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable && $past(!enable) && $past(!enable, 2) |-> !llr_valid);

  new_unit_fits :
  assert property (@(posedge clk) disable iff (!rst_n) pack_p2_units <= UNITS);

endmodule

bind kb_dm_pack kb_dm_pack_checker #(
    .UNITS(UNITS),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .pack_fill(pack_fill),
    .pack_flush(pack_flush),
    .pack_emit(pack_emit),
    .pack_start(pack_start),
    .pack_p2_units(pack_p2_units),
    .llr_valid(llr_valid),
    .llr_sof(llr_sof)
);
