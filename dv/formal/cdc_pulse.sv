module cdc_pulse (
    input wire src_clk,
    input wire dst_clk,
    input wire src_rst_req_n,
    input wire dst_rst_req_n,
    input wire [1:0] src_pulse
);

  reg src_rst_n;
  reg dst_rst_n;
  always @(posedge src_clk or negedge src_rst_req_n) begin
    if (!src_rst_req_n) src_rst_n <= 1'b0;
    else src_rst_n <= 1'b1;
  end
  always @(posedge dst_clk or negedge dst_rst_req_n) begin
    if (!dst_rst_req_n) dst_rst_n <= 1'b0;
    else dst_rst_n <= 1'b1;
  end

  wire [1:0] dst_pulse;

  kb_pulse_cdc #(
      .W(2)
  ) u_cdc (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  kb_pulse_cdc_chk #(
      .W(2),
      .COUNT_W(4)
  ) u_chk (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  initial assume (!src_rst_req_n && !dst_rst_req_n);

endmodule
