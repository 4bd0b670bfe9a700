module kb_fft #(
    parameter integer NPTS       = 128,
    parameter integer W          = 16,
    parameter integer INVERSE    = 0,
    parameter integer KEEP_FIRST = 0,
    parameter integer KEEP_COUNT = NPTS
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [$clog2(NPTS)-1:0] scale,
    input  wire [    NPTS*2*W-1:0] in_data,
    output wire                    out_valid,
    output wire [    NPTS*2*W-1:0] out_data,
    output wire                    sat
);

  localparam integer LOG2_NPTS = $clog2(NPTS);
  `include "kb_widths.vh"

  // twiddle stages follow odd butterfly stages while the pair spans 8 points or more
  localparam integer TWIDDLES = (LOG2_NPTS - 1) / 2;
  localparam integer LATENCY = LOG2_NPTS + 2 * TWIDDLES;

  function integer bit_reverse;
    input integer value;
    integer k;
    begin
      bit_reverse = 0;
      for (k = 0; k < LOG2_NPTS; k = k + 1) begin
        bit_reverse = bit_reverse | (((value >> k) & 1) << (LOG2_NPTS - 1 - k));
      end
    end
  endfunction

  // Saturation of the last stage is reported for the kept outputs only. The adders of the other
  // outputs then drive nothing and synthesis removes them.
  function [NPTS-1:0] keep_mask;
    input integer first;
    input integer count;
    integer k;
    begin
      keep_mask = {NPTS{1'b0}};
      for (k = 0; k < NPTS; k = k + 1) begin
        if (bit_reverse(k) >= first && bit_reverse(k) < first + count) keep_mask[k] = 1'b1;
      end
    end
  endfunction

  localparam [NPTS-1:0] LAST_MASK = keep_mask(KEEP_FIRST, KEEP_COUNT);

  // the inverse swaps re and im at both ports, which equals conjugation without a negate
  wire [NPTS*2*W-1:0] fft_in_data;
  wire [NPTS*2*W-1:0] fft_stage_data[0:LOG2_NPTS];
  wire fft_stage_sat[0:LOG2_NPTS];

  genvar k;
  generate
    for (k = 0; k < NPTS; k = k + 1) begin : g_port
      localparam integer BIN = bit_reverse(k);
      if (INVERSE != 0) begin : g_swap
        assign fft_in_data[2*W*k+:2*W] = {in_data[2*W*k+:W], in_data[2*W*k+W+:W]};
        assign out_data[2*W*k+:2*W] = {
          fft_stage_data[LOG2_NPTS][2*W*BIN+:W], fft_stage_data[LOG2_NPTS][2*W*BIN+W+:W]
        };
      end else begin : g_keep
        assign fft_in_data[2*W*k+:2*W] = in_data[2*W*k+:2*W];
        assign out_data[2*W*k+:2*W] = fft_stage_data[LOG2_NPTS][2*W*BIN+:2*W];
      end
    end
  endgenerate

  assign fft_stage_data[0] = fft_in_data;
  assign fft_stage_sat[0]  = 1'b0;

  genvar s;
  generate
    for (s = 0; s < LOG2_NPTS; s = s + 1) begin : g_stage
      // the scale bit meets its block at the stage input
      localparam integer DELAY = s + 2 * (s / 2);
      wire stage_scale;
      wire [NPTS*2*W-1:0] butterfly_data;
      wire butterfly_sat;

      if (DELAY == 0) begin : g_scale_now
        assign stage_scale = scale[s];
      end else begin : g_scale_delay
        reg [DELAY-1:0] scale_pipe;
        if (DELAY == 1) begin : g_one
          always @(posedge clk) scale_pipe <= scale[s];
        end else begin : g_many
          always @(posedge clk) scale_pipe <= {scale_pipe[DELAY-2:0], scale[s]};
        end
        assign stage_scale = scale_pipe[DELAY-1];
      end

      kb_fft_butterfly #(
          .NPTS    (NPTS),
          .W       (W),
          .STAGE   (s),
          .SAT_MASK((s == LOG2_NPTS - 1) ? LAST_MASK : {NPTS{1'b1}})
      ) u_butterfly (
          .clk     (clk),
          .scale   (stage_scale),
          .in_sat  (fft_stage_sat[s]),
          .in_data (fft_stage_data[s]),
          .out_sat (butterfly_sat),
          .out_data(butterfly_data)
      );

      if ((s % 2 == 1) && (s <= LOG2_NPTS - 2)) begin : g_twiddle
        kb_fft_twiddle #(
            .NPTS (NPTS),
            .W    (W),
            .TW_W (TW_W),
            .STAGE(s)
        ) u_twiddle (
            .clk     (clk),
            .in_sat  (butterfly_sat),
            .in_data (butterfly_data),
            .out_sat (fft_stage_sat[s+1]),
            .out_data(fft_stage_data[s+1])
        );
      end else begin : g_direct
        assign fft_stage_sat[s+1]  = butterfly_sat;
        assign fft_stage_data[s+1] = butterfly_data;
      end
    end
  endgenerate

  // valid pipeline
  reg [LATENCY-1:0] fft_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid <= {LATENCY{1'b0}};
    end else begin
      fft_valid <= {fft_valid[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = fft_valid[LATENCY-1];
  assign sat = out_valid & fft_stage_sat[LOG2_NPTS];

endmodule
