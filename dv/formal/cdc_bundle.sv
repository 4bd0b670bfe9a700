module cdc_bundle #(
    parameter int ACK_STAGES = 2
) (
    input wire src_clk,
    input wire dst_clk,
    input wire src_rst_req_n,
    input wire dst_rst_req_n,
    input wire src_start,
    input wire [3:0] src_data,
    input wire ack_free
);

  // each reset asserts at any time and is released on its own clock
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

  wire src_busy;
  wire src_done;
  wire src_link;
  wire dst_valid;
  wire [3:0] dst_data;
  wire dst_link;

  // the acknowledgment comes at or after each delivery, once, and is
  // forgotten when the link drops, as the configuration promotion does
  reg dst_owed;
  wire dst_ack = (dst_valid || dst_owed) && dst_link && ack_free;
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_owed <= 1'b0;
    else if (dst_ack || !dst_link) dst_owed <= 1'b0;
    else if (dst_valid) dst_owed <= 1'b1;
  end

  kb_bundle_cdc #(
      .W(4),
      .REQ_STAGES(2),
      .ACK_STAGES(ACK_STAGES)
  ) u_cdc (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_start(src_start),
      .src_data(src_data),
      .src_busy(src_busy),
      .src_done(src_done),
      .src_link(src_link),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data(dst_data),
      .dst_ack(dst_ack),
      .dst_link(dst_link)
  );

  kb_bundle_cdc_chk #(
      .W(4),
      .DELIVERY(5)
  ) u_chk (
      .src_clk(src_clk),
      .src_rst_n(src_rst_n),
      .src_start(src_start),
      .src_data(src_data),
      .src_busy(src_busy),
      .src_done(src_done),
      .src_link(src_link),
      .dst_clk(dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data(dst_data)
  );

  // both resets at power-up
  initial assume (!src_rst_req_n && !dst_rst_req_n);

endmodule
