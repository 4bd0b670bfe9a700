module kb_fft_core #(
    parameter integer NPTS       = 128,
    parameter integer W          = 16,
    parameter integer KEEP_FIRST = 0,
    parameter integer KEEP_COUNT = NPTS
) (
    input  wire                    clk,
    input  wire [$clog2(NPTS)-1:0] scale,
    input  wire [    NPTS*2*W-1:0] in_data,
    output wire [    NPTS*2*W-1:0] out_data,
    output wire                    sat
);

  localparam integer LOG2_NPTS = $clog2(NPTS);
  localparam integer LAST_STAGE = LOG2_NPTS - 1;
  `include "kb_widths.vh"

  function integer bin_point;
    input integer value;
    integer k;
    begin
      bin_point = 0;
      for (k = 0; k < LOG2_NPTS; k = k + 1) begin
        bin_point = bin_point | (((value >> k) & 1) << (LOG2_NPTS - 1 - k));
      end
    end
  endfunction

  wire [NPTS*2*W-1:0] fft_stage_data[0:LOG2_NPTS];
  wire fft_stage_sat[0:LOG2_NPTS];

  assign fft_stage_data[0] = in_data;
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

      // only the last stage drops the flags of outputs that are not kept
      kb_fft_butterfly #(
          .NPTS      (NPTS),
          .W         (W),
          .STAGE     (s),
          .KEEP_FIRST((s == LAST_STAGE) ? KEEP_FIRST : 0),
          .KEEP_COUNT((s == LAST_STAGE) ? KEEP_COUNT : NPTS)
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

  // bins in natural order
  genvar k;
  generate
    for (k = 0; k < NPTS; k = k + 1) begin : g_bin
      assign out_data[2*W*k+:2*W] = fft_stage_data[LOG2_NPTS][2*W*bin_point(k)+:2*W];
    end
  endgenerate

  assign sat = fft_stage_sat[LOG2_NPTS];

endmodule
