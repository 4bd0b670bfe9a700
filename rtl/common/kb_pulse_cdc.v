module kb_pulse_cdc #(
    parameter integer W = 1
) (
    input  wire         src_clk,
    input  wire         src_rst_n,
    input  wire [W-1:0] src_pulse,
    input  wire         dst_clk,
    input  wire         dst_rst_n,
    output wire [W-1:0] dst_pulse
);

  reg [W-1:0] pulse_pend_q;
  wire pulse_busy;
  wire pulse_link;
  wire pulse_send;
  wire pulse_valid;
  wire [W-1:0] pulse_data;
  // completion and destination link are not needed by a pulse crossing
  /* verilator lint_off UNUSEDSIGNAL */
  wire pulse_done;
  wire pulse_dst_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // events are merged while a transfer is in flight and dropped while the crossing is in reset
  assign pulse_send = ~pulse_busy & pulse_link & (|pulse_pend_q);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      pulse_pend_q <= {W{1'b0}};
    end else if (!pulse_link) begin
      pulse_pend_q <= {W{1'b0}};
    end else if (pulse_send) begin
      pulse_pend_q <= src_pulse;
    end else begin
      pulse_pend_q <= pulse_pend_q | src_pulse;
    end
  end

  kb_bundle_cdc #(
      .W(W)
  ) u_bundle (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_start(pulse_send),
      .src_data (pulse_pend_q),
      .src_busy (pulse_busy),
      .src_done (pulse_done),
      .src_link (pulse_link),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(pulse_valid),
      .dst_data (pulse_data),
      .dst_ack  (pulse_valid),
      .dst_link (pulse_dst_link)
  );

  assign dst_pulse = pulse_valid ? pulse_data : {W{1'b0}};

endmodule
