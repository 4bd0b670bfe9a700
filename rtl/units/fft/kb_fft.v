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

  // Past 8 points the transform is its first radix-2^2 stage pair, built as 4-point transforms,
  // the twiddle stage after it and four transforms of a quarter of the size. This equals the
  // in-place stage chain, provided the kept range of the last stage is the same in each quarter.
  localparam integer QUARTER = NPTS / 4;
  localparam SPLIT = (LOG2_NPTS >= 4) && (KEEP_FIRST % 4 == 0) && (KEEP_COUNT % 4 == 0);

  // the inverse swaps re and im at both ports, which equals conjugation without a negate
  wire [NPTS*2*W-1:0] fft_in_data;
  wire [NPTS*2*W-1:0] fft_out_data;
  wire fft_sat;

  genvar k;
  genvar q;
  generate
    for (k = 0; k < NPTS; k = k + 1) begin : g_port
      if (INVERSE != 0) begin : g_swap
        assign fft_in_data[2*W*k+:2*W] = {in_data[2*W*k+:W], in_data[2*W*k+W+:W]};
        assign out_data[2*W*k+:2*W] = {fft_out_data[2*W*k+:W], fft_out_data[2*W*k+W+:W]};
      end else begin : g_keep
        assign fft_in_data[2*W*k+:2*W] = in_data[2*W*k+:2*W];
        assign out_data[2*W*k+:2*W] = fft_out_data[2*W*k+:2*W];
      end
    end

    if (SPLIT) begin : g_split
      localparam integer QUARTER_LOG2 = LOG2_NPTS - 2;
      localparam integer QUARTER_LATENCY = QUARTER_LOG2 + 2 * ((QUARTER_LOG2 - 1) / 2);
      // two butterfly stages and the twiddle stage
      localparam integer HEAD_LATENCY = 4;
      localparam integer TAIL_SCALE_W = LOG2_NPTS - 2;

      wire [QUARTER-1:0] kernel_sat;
      wire [NPTS*2*W-1:0] head_data;
      wire [NPTS*2*W-1:0] twiddle_data;
      wire twiddle_sat;
      wire [3:0] quarter_sat;
      reg [TAIL_SCALE_W*HEAD_LATENCY-1:0] fft_scale_pipe;
      reg [QUARTER_LATENCY-1:0] fft_head_sat_pipe;

      // first stage pair on points k, k + N/4, k + N/2 and k + 3N/4
      for (k = 0; k < QUARTER; k = k + 1) begin : g_kernel
        wire [4*2*W-1:0] kernel_out;

        kb_fft_core #(
            .NPTS(4),
            .W   (W)
        ) u_kernel (
            .clk     (clk),
            .scale   (scale[1:0]),
            .in_data ({
              fft_in_data[2*W*(k+3*QUARTER)+:2*W],
              fft_in_data[2*W*(k+2*QUARTER)+:2*W],
              fft_in_data[2*W*(k+QUARTER)+:2*W],
              fft_in_data[2*W*k+:2*W]
            }),
            .out_data(kernel_out),
            .sat     (kernel_sat[k])
        );

        // bin b of the kernel goes back to point k + bit_reverse(b) N/4
        assign head_data[2*W*k+:2*W] = kernel_out[0+:2*W];
        assign head_data[2*W*(k+2*QUARTER)+:2*W] = kernel_out[2*W+:2*W];
        assign head_data[2*W*(k+QUARTER)+:2*W] = kernel_out[4*W+:2*W];
        assign head_data[2*W*(k+3*QUARTER)+:2*W] = kernel_out[6*W+:2*W];
      end

      kb_fft_twiddle #(
          .NPTS (NPTS),
          .W    (W),
          .TW_W (TW_W),
          .STAGE(1)
      ) u_twiddle (
          .clk     (clk),
          .in_sat  (|kernel_sat),
          .in_data (head_data),
          .out_sat (twiddle_sat),
          .out_data(twiddle_data)
      );

      // remaining scale bits to the quarters, and the flag of the first stages to the output
      always @(posedge clk) begin
        fft_scale_pipe <= {
          fft_scale_pipe[TAIL_SCALE_W*(HEAD_LATENCY-1)-1:0], scale[LOG2_NPTS-1:2]
        };
        fft_head_sat_pipe <= {fft_head_sat_pipe[QUARTER_LATENCY-2:0], twiddle_sat};
      end

      for (q = 0; q < 4; q = q + 1) begin : g_quarter
        // bin m of quarter q is bin 4m + r of the block, r being q with its two bits swapped
        localparam integer RESIDUE = ((q & 1) << 1) | (q >> 1);
        wire [QUARTER*2*W-1:0] quarter_out;

        kb_fft_core #(
            .NPTS      (QUARTER),
            .W         (W),
            .KEEP_FIRST(KEEP_FIRST / 4),
            .KEEP_COUNT(KEEP_COUNT / 4)
        ) u_quarter (
            .clk     (clk),
            .scale   (fft_scale_pipe[TAIL_SCALE_W*(HEAD_LATENCY-1)+:TAIL_SCALE_W]),
            .in_data (twiddle_data[2*W*QUARTER*q+:2*W*QUARTER]),
            .out_data(quarter_out),
            .sat     (quarter_sat[q])
        );

        for (k = 0; k < QUARTER; k = k + 1) begin : g_bin
          assign fft_out_data[2*W*(4*k+RESIDUE)+:2*W] = quarter_out[2*W*k+:2*W];
        end
      end

      assign fft_sat = fft_head_sat_pipe[QUARTER_LATENCY-1] | (|quarter_sat);

    end else begin : g_chain
      kb_fft_core #(
          .NPTS      (NPTS),
          .W         (W),
          .KEEP_FIRST(KEEP_FIRST),
          .KEEP_COUNT(KEEP_COUNT)
      ) u_core (
          .clk     (clk),
          .scale   (scale),
          .in_data (fft_in_data),
          .out_data(fft_out_data),
          .sat     (fft_sat)
      );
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
  assign sat = out_valid & fft_sat;

endmodule
