module kb_cpr_winner #(
    parameter integer SUM_W = 16
) (
    input wire clk,
    input wire advance,
    input wire [32*SUM_W-1:0] window,
    input wire [31:0] active,
    output wire [4:0] slot
);

  localparam [SUM_W-1:0] BLOCKED = {SUM_W{1'b1}};

  // ties go to the lower slot, which is the more negative angle
  wire [SUM_W-1:0] win_s1_sum[0:7];
  wire [4:0] win_s1_slot[0:7];
  wire [SUM_W-1:0] win_s2_sum[0:1];
  wire [4:0] win_s2_slot[0:1];
  reg [4:0] win_s3_slot;

  wire [SUM_W-1:0] win_masked[0:31];

  genvar h;
  generate
    for (h = 0; h < 32; h = h + 1) begin : g_mask
      assign win_masked[h] = active[h] ? window[h*SUM_W+:SUM_W] : BLOCKED;
    end
  endgenerate

  // 32 to 8
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_first
      wire pick_b = win_masked[4*g+1] < win_masked[4*g];
      wire pick_d = win_masked[4*g+3] < win_masked[4*g+2];
      wire [SUM_W-1:0] low_sum = pick_b ? win_masked[4*g+1] : win_masked[4*g];
      wire [SUM_W-1:0] high_sum = pick_d ? win_masked[4*g+3] : win_masked[4*g+2];
      wire [1:0] low_slot = pick_b ? 2'd1 : 2'd0;
      wire [1:0] high_slot = pick_d ? 2'd3 : 2'd2;
      wire pick_high = high_sum < low_sum;
      reg [SUM_W-1:0] sum_q;
      reg [4:0] slot_q;
      always @(posedge clk) begin
        if (advance) begin
          sum_q  <= pick_high ? high_sum : low_sum;
          slot_q <= {g[2:0], pick_high ? high_slot : low_slot};
        end
      end
      assign win_s1_sum[g]  = sum_q;
      assign win_s1_slot[g] = slot_q;
    end

    // 8 to 2
    for (g = 0; g < 2; g = g + 1) begin : g_second
      wire pick_b = win_s1_sum[4*g+1] < win_s1_sum[4*g];
      wire pick_d = win_s1_sum[4*g+3] < win_s1_sum[4*g+2];
      wire [SUM_W-1:0] low_sum = pick_b ? win_s1_sum[4*g+1] : win_s1_sum[4*g];
      wire [SUM_W-1:0] high_sum = pick_d ? win_s1_sum[4*g+3] : win_s1_sum[4*g+2];
      wire [4:0] low_slot = pick_b ? win_s1_slot[4*g+1] : win_s1_slot[4*g];
      wire [4:0] high_slot = pick_d ? win_s1_slot[4*g+3] : win_s1_slot[4*g+2];
      wire pick_high = high_sum < low_sum;
      reg [SUM_W-1:0] sum_q;
      reg [4:0] slot_q;
      always @(posedge clk) begin
        if (advance) begin
          sum_q  <= pick_high ? high_sum : low_sum;
          slot_q <= pick_high ? high_slot : low_slot;
        end
      end
      assign win_s2_sum[g]  = sum_q;
      assign win_s2_slot[g] = slot_q;
    end
  endgenerate

  // 2 to 1
  always @(posedge clk) begin
    if (advance) begin
      win_s3_slot <= (win_s2_sum[1] < win_s2_sum[0]) ? win_s2_slot[1] : win_s2_slot[0];
    end
  end

  assign slot = win_s3_slot;

endmodule
