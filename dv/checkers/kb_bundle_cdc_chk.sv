module kb_bundle_cdc_chk #(
    parameter int W = 32,
    parameter int DELIVERY = 5
) (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_start,
    input logic [W-1:0] src_data,
    input logic src_busy,
    input logic src_done,
    input logic src_link,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_valid,
    input logic [W-1:0] dst_data
);

  // either reset clears the whole crossing, so the bookkeeping follows both
  wire both_rst_n = src_rst_n && dst_rst_n;

  // transfers started, delivered and completed, counted modulo 4
  reg [1:0] started;
  reg [1:0] completed;
  reg [W-1:0] sent;
  reg [1:0] delivered;
  reg [3:0] waiting;

  // The link is seen two clocks late, so it can still read high just after
  // a crossing reset. A start is counted once the source side has left that
  // reset, on the second source edge after both resets are released.
  reg [1:0] src_live;
  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) src_live <= 2'b00;
    else src_live <= {src_live[0], 1'b1};
  end

  wire accept = src_start && !src_busy && src_link && src_live[1];
  wire outstanding = started != delivered;

  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      started <= 2'd0;
      completed <= 2'd0;
    end else begin
      if (accept) started <= started + 2'd1;
      if (src_done && !src_fresh) completed <= completed + 2'd1;
    end
  end

  always @(posedge src_clk) if (accept) sent <= src_data;

  // A pulse that rose with a reset can still be sampled on the next edge,
  // so the first edge after a reset is not judged.
  reg src_fresh;
  reg dst_fresh;
  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) src_fresh <= 1'b1;
    else src_fresh <= 1'b0;
  end
  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) dst_fresh <= 1'b1;
    else dst_fresh <= 1'b0;
  end

  // the destination side leaves the crossing reset on its second edge
  reg [1:0] dst_live;
  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) dst_live <= 2'b00;
    else dst_live <= {dst_live[0], 1'b1};
  end

  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) begin
      delivered <= 2'd0;
      waiting <= 4'd0;
    end else begin
      if (dst_valid && !dst_fresh) delivered <= delivered + 2'd1;
      if (outstanding && !dst_valid) begin
        if (dst_live[1]) waiting <= waiting + 4'd1;
      end else waiting <= 4'd0;
    end
  end

  wire delivery_ok = outstanding && started == delivered + 2'd1 && dst_data == sent;
  wire done_ok = !outstanding && started == completed + 2'd1;
  wire delivery_late = outstanding && !dst_valid && waiting >= DELIVERY;

`ifdef FORMAL
  always @(posedge dst_clk) if (both_rst_n) a_delivered_once : assert (!(dst_valid && !dst_fresh) || delivery_ok);
  always @(posedge src_clk) if (both_rst_n) a_done_after_delivery : assert (!(src_done && !src_fresh) || done_ok);
  always @(posedge dst_clk) if (both_rst_n) a_delivered_in_time : assert (!delivery_late);
`else
  a_delivered_once :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n) (dst_valid && !dst_fresh) |-> delivery_ok);

  a_done_after_delivery :
  assert property (@(posedge src_clk) disable iff (!both_rst_n) (src_done && !src_fresh) |-> done_ok);

  a_delivered_in_time :
  assert property (@(posedge dst_clk) disable iff (!both_rst_n) !delivery_late);
`endif

endmodule

`ifndef FORMAL
bind kb_bundle_cdc kb_bundle_cdc_chk #(
    .W(W),
    .DELIVERY(REQ_STAGES + 3)
) u_bundle_cdc_chk (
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
`endif
