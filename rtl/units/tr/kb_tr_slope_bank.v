module kb_tr_slope_bank #(
    parameter integer COUNT  = 64,
    parameter integer GROUP  = 8,
    parameter integer PROD_W = 24,
    parameter integer SUM_W  = 27
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    tone_valid,
    input  wire                    dump,
    input  wire                    shift,
    input  wire [COUNT*PROD_W-1:0] tone_re,
    input  wire [COUNT*PROD_W-1:0] tone_im,
    output wire [ GROUP*SUM_W-1:0] held_re,
    output wire [ GROUP*SUM_W-1:0] held_im,
    output wire                    sat
);

  // saturating 8-block sum of one tone term
  function automatic [SUM_W:0] bin_add;
    input [SUM_W-1:0] sum;
    input [PROD_W-1:0] value;
    reg signed [SUM_W:0] total;
    begin
      total = $signed({sum[SUM_W-1], sum}) +
          $signed({{(SUM_W + 1 - PROD_W) {value[PROD_W-1]}}, value});
      if (total[SUM_W] != total[SUM_W-1]) begin
        bin_add = {1'b1, total[SUM_W], {(SUM_W - 1) {~total[SUM_W]}}};
      end else begin
        bin_add = {1'b0, total[SUM_W-1:0]};
      end
    end
  endfunction

  // 8-block sums and the held copy
  // The held copy moves down by one group a clock, so the first group is always the one read.
  wire [COUNT*SUM_W-1:0] bank_held_re;
  wire [COUNT*SUM_W-1:0] bank_held_im;
  wire [COUNT*2-1:0] bank_sat;

  genvar bin;
  generate
    for (bin = 0; bin < COUNT; bin = bin + 1) begin : g_bin
      reg  [SUM_W-1:0] acc_re_q;
      reg  [SUM_W-1:0] acc_im_q;
      reg  [SUM_W-1:0] held_re_q;
      reg  [SUM_W-1:0] held_im_q;
      wire [  SUM_W:0] next_re = bin_add(acc_re_q, tone_re[bin*PROD_W+:PROD_W]);
      wire [  SUM_W:0] next_im = bin_add(acc_im_q, tone_im[bin*PROD_W+:PROD_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_re_q <= {SUM_W{1'b0}};
          acc_im_q <= {SUM_W{1'b0}};
        end else if (dump) begin
          acc_re_q <= {SUM_W{1'b0}};
          acc_im_q <= {SUM_W{1'b0}};
        end else if (tone_valid) begin
          acc_re_q <= next_re[SUM_W-1:0];
          acc_im_q <= next_im[SUM_W-1:0];
        end
      end

      if (bin + GROUP < COUNT) begin : g_shift
        always @(posedge clk) begin
          if (dump) begin
            held_re_q <= next_re[SUM_W-1:0];
            held_im_q <= next_im[SUM_W-1:0];
          end else if (shift) begin
            held_re_q <= bank_held_re[(bin+GROUP)*SUM_W+:SUM_W];
            held_im_q <= bank_held_im[(bin+GROUP)*SUM_W+:SUM_W];
          end
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (dump) begin
            held_re_q <= next_re[SUM_W-1:0];
            held_im_q <= next_im[SUM_W-1:0];
          end
        end
      end

      assign bank_held_re[bin*SUM_W+:SUM_W] = held_re_q;
      assign bank_held_im[bin*SUM_W+:SUM_W] = held_im_q;
      assign bank_sat[2*bin] = tone_valid & next_re[SUM_W];
      assign bank_sat[2*bin+1] = tone_valid & next_im[SUM_W];
    end
  endgenerate

  assign held_re = bank_held_re[GROUP*SUM_W-1:0];
  assign held_im = bank_held_im[GROUP*SUM_W-1:0];
  assign sat = |bank_sat;

endmodule
