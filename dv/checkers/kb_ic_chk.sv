module kb_ic_chk (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic adc_valid,
    input logic armed,
    input logic ic_valid,
    input logic ic_underrun,
    input logic ic_ready,
    input logic [17:0] gain_x,
    input logic [17:0] gain_y
);

  localparam int LATENCY = 8;

  // a word comes out only if it was taken while running
  // $past looks back before the reset until the pipeline has refilled
  int unsigned since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset <= LATENCY) since_reset <= since_reset + 1;
  end
  wire settled = since_reset > LATENCY;

  a_valid_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) ic_valid |-> $past(
      adc_valid && run, LATENCY
  ));

  a_valid_running :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) ic_valid |-> $past(run));

  // underrun only for a missing word after the first one
  a_underrun_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) ic_underrun |-> $past(
      run && armed && !adc_valid
  ));

  a_underrun_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) run && armed && !adc_valid |=> ic_underrun);

  // the gear runs once per start of the unit
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) ic_ready && run |=> ic_ready || !run);

  a_ready_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> !ic_ready);

  a_gain_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) gain_x != 0 && gain_y != 0);

endmodule

bind kb_ic kb_ic_chk u_ic_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .adc_valid(adc_valid),
    .armed(ic_armed),
    .ic_valid(ic_valid),
    .ic_underrun(ic_underrun),
    .ic_ready(ic_ready),
    .gain_x(u_pol_x.pol_gain),
    .gain_y(u_pol_y.pol_gain)
);
