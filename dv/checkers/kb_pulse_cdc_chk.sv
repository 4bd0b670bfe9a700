module kb_pulse_cdc_chk #(
    parameter int W = 1,
    parameter int COUNT_W = 16,
    parameter int ROUNDS = 17
) (
    input logic src_clk,
    input logic src_rst_n,
    input logic [W-1:0] src_pulse,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic [W-1:0] dst_pulse
);

  wire both_rst_n = src_rst_n && dst_rst_n;

  // The inner crossing leaves reset on the second source edge after both
  // resets are released, and its link is up from the fifth. Events raised
  // before then can be dropped, as the control chapter allows for a few
  // cycles after a reset.
  reg [4:0] src_live;
  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) src_live <= 5'b00000;
    else src_live <= {src_live[3:0], 1'b1};
  end

  // a pulse that rose with a reset can still be sampled on the next edge
  reg dst_fresh;
  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) dst_fresh <= 1'b1;
    else dst_fresh <= 1'b0;
  end

  // A round is a source edge after at least one destination edge, so each
  // synchronizer stage on either side moves at least once per round. An event
  // that just misses a word waits for that word (5 rounds), its acknowledgment
  // (4), the next start (1) and the next word (5), and the pulse is sampled
  // one round later, so 17 rounds without it is a loss.
  reg dst_tick;
  reg dst_tick_seen;
  always @(posedge dst_clk or negedge both_rst_n) begin
    if (!both_rst_n) dst_tick <= 1'b0;
    else dst_tick <= !dst_tick;
  end

  wire round = dst_tick != dst_tick_seen;
  always @(posedge src_clk or negedge both_rst_n) begin
    if (!both_rst_n) dst_tick_seen <= 1'b0;
    else dst_tick_seen <= dst_tick;
  end

  // per bit: events raised, pulses delivered, and the deliveries seen at the
  // last event, after which one more delivery is owed
  reg [COUNT_W-1:0] raised[W];
  reg [COUNT_W-1:0] deliveries[W];
  reg [COUNT_W-1:0] owed_after[W];
  reg owed[W];
  reg [4:0] rounds[W];

  genvar b;
  for (b = 0; b < W; b = b + 1) begin : g_bit
    wire still_owed = owed[b] && deliveries[b] == owed_after[b];

    always @(posedge src_clk or negedge both_rst_n) begin
      if (!both_rst_n) begin
        raised[b] <= '0;
        owed[b] <= 1'b0;
        owed_after[b] <= '0;
        rounds[b] <= 5'd0;
      end else begin
        if (src_pulse[b] && src_live[4]) begin
          if (raised[b] != '1) raised[b] <= raised[b] + 1'b1;
          owed[b] <= 1'b1;
          owed_after[b] <= deliveries[b];
          rounds[b] <= 5'd0;
        end else if (still_owed && round && rounds[b] != 5'd31) rounds[b] <= rounds[b] + 5'd1;
      end
    end

    always @(posedge dst_clk or negedge both_rst_n) begin
      if (!both_rst_n) deliveries[b] <= '0;
      else if (dst_pulse[b] && !dst_fresh) deliveries[b] <= deliveries[b] + 1'b1;
    end

    // the count stops at all ones, which ends this check
    wire never_more = raised[b] != deliveries[b] || raised[b] == '1;
    wire late = still_owed && rounds[b] >= ROUNDS;

`ifdef FORMAL
    // yosys does not scope labels by generate block
    always @(posedge dst_clk) if (both_rst_n) assert (!(dst_pulse[b] && !dst_fresh) || never_more);
    always @(posedge src_clk) if (both_rst_n) assert (!late);
`else
    a_no_extra_pulse :
    assert property (@(posedge dst_clk) disable iff (!both_rst_n) (dst_pulse[b] && !dst_fresh) |-> never_more);

    a_event_arrives :
    assert property (@(posedge src_clk) disable iff (!both_rst_n) !late);
`endif
  end

endmodule

`ifndef FORMAL
bind kb_pulse_cdc kb_pulse_cdc_chk #(
    .W(W)
) u_pulse_cdc_chk (
    .src_clk(src_clk),
    .src_rst_n(src_rst_n),
    .src_pulse(src_pulse),
    .dst_clk(dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_pulse(dst_pulse)
);
`endif
