module kb_bundle_cdc #(
    parameter integer W = 32,
    parameter integer REQ_STAGES = 2,
    parameter integer ACK_STAGES = 2
) (
    input  wire         src_clk,
    input  wire         src_rst_n,
    input  wire         src_start,
    input  wire [W-1:0] src_data,
    output wire         src_busy,
    output wire         src_done,
    output wire         src_link,
    input  wire         dst_clk,
    input  wire         dst_rst_n,
    output wire         dst_valid,
    output wire [W-1:0] dst_data,
    input  wire         dst_ack,
    output wire         dst_link
);

  wire both_rst_n;
  wire src_xrst_n;
  wire dst_xrst_n;
  reg src_up_q;
  reg dst_up_q;

  reg src_req_q;
  reg [ACK_STAGES-1:0] src_ack_sync_q;
  reg src_ack_last_q;
  reg src_done_q;
  reg [W-1:0] src_hold_q;
  wire src_ack;
  wire src_go;

  reg [REQ_STAGES-1:0] dst_req_sync_q;
  reg dst_seen_q;
  reg dst_new_q;
  reg dst_ack_q;
  reg dst_valid_q;
  reg [W-1:0] dst_data_q;
  wire dst_req;
  wire dst_new;

  // crossing reset, asserted on both sides at once by either reset
  assign both_rst_n = src_rst_n & dst_rst_n;

  kb_rst_sync u_src_xrst (
      .clk(src_clk),
      .rst_n_in(both_rst_n),
      .rst_n_out(src_xrst_n)
  );

  kb_rst_sync u_dst_xrst (
      .clk(dst_clk),
      .rst_n_in(both_rst_n),
      .rst_n_out(dst_xrst_n)
  );

  // link flags are clean in the local reset domain and drop two clocks after a crossing reset
  always @(posedge src_clk or negedge src_xrst_n) begin
    if (!src_xrst_n) begin
      src_up_q <= 1'b0;
    end else begin
      src_up_q <= 1'b1;
    end
  end

  always @(posedge dst_clk or negedge dst_xrst_n) begin
    if (!dst_xrst_n) begin
      dst_up_q <= 1'b0;
    end else begin
      dst_up_q <= 1'b1;
    end
  end

  kb_bit_sync #(
      .W(1)
  ) u_src_link (
      .clk(src_clk),
      .rst_n(src_rst_n),
      .d(src_up_q),
      .q(src_link)
  );

  kb_bit_sync #(
      .W(1)
  ) u_dst_link (
      .clk(dst_clk),
      .rst_n(dst_rst_n),
      .d(dst_up_q),
      .q(dst_link)
  );

  // source side
  assign src_ack  = src_ack_sync_q[ACK_STAGES-1];
  // busy lasts through the done pulse to keep a new start out of that cycle
  assign src_busy = (src_req_q ^ src_ack_last_q) | src_done_q;
  assign src_go   = src_start & ~src_busy & src_link;

  always @(posedge src_clk or negedge src_xrst_n) begin
    if (!src_xrst_n) begin
      src_req_q <= 1'b0;
      src_ack_sync_q <= {ACK_STAGES{1'b0}};
      src_ack_last_q <= 1'b0;
    end else begin
      if (src_go) begin
        src_req_q <= ~src_req_q;
      end
      src_ack_sync_q <= {src_ack_sync_q[ACK_STAGES-2:0], dst_ack_q};
      src_ack_last_q <= src_ack;
    end
  end

  // no reset on the hold register, because a reset must never change a word being captured
  always @(posedge src_clk) begin
    if (src_go) begin
      src_hold_q <= src_data;
    end
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_done_q <= 1'b0;
    end else begin
      src_done_q <= src_ack ^ src_ack_last_q;
    end
  end

  assign src_done = src_done_q;

  // destination side
  assign dst_req  = dst_req_sync_q[REQ_STAGES-1];
  assign dst_new  = dst_req ^ dst_seen_q;

  always @(posedge dst_clk or negedge dst_xrst_n) begin
    if (!dst_xrst_n) begin
      dst_req_sync_q <= {REQ_STAGES{1'b0}};
      dst_seen_q <= 1'b0;
      dst_new_q <= 1'b0;
      dst_ack_q <= 1'b0;
    end else begin
      dst_req_sync_q <= {dst_req_sync_q[REQ_STAGES-2:0], src_req_q};
      dst_seen_q <= dst_req;
      dst_new_q <= dst_new;
      if (dst_ack) begin
        dst_ack_q <= dst_seen_q;
      end
    end
  end

  always @(posedge dst_clk) begin
    if (dst_new) begin
      dst_data_q <= src_hold_q;
    end
  end

  // valid is retimed on the local reset, where a crossing reset can only remove it
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= dst_new_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
