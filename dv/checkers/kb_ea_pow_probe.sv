module kb_ea_pow_probe (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic check,
    input logic [23:0] level,
    input logic [32:0] last,
    input logic [32:0] low,
    input logic [1:0] run,
    input logic [16:0] ceiling,
    input logic conv
);

  bit trace;
  longint unsigned cycle = 0;

  initial trace = $test$plusargs("pow_trace");

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (trace && rst_n && restart) $display("pow_trace clk %0d restart", cycle);
    if (trace && rst_n && check) begin
      $display("pow_trace clk %0d level %0d window %0d lowest %0d run %0d ceiling %0d conv %0b",
               cycle, level, last >> 9, low >> 9, run, ceiling, conv);
    end
  end

  // a flag raised in the first clock of a restart would end the CMA step on the old solution
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !conv);

endmodule

bind kb_ea_pow kb_ea_pow_probe u_pow_probe (
    .clk(clk),
    .rst_n(rst_n),
    .restart(restart),
    .check(ea_pow_check),
    .level(ea_pow_level),
    .last(ea_pow_last),
    .low(ea_pow_low),
    .run(ea_pow_run),
    .ceiling(ea_pow_thresh),
    .conv(conv)
);
