module kb_dm_llr_lane #(
    parameter integer SYM_W  = 12,
    parameter integer LLR_W  = 8,
    parameter integer GAIN_W = 16,
    parameter integer KINV_W = 14
) (
    input wire clk,
    input wire [2*SYM_W-1:0] in_x,
    input wire [2*SYM_W-1:0] in_y,
    input wire [1:0] in_format,
    input wire [3*GAIN_W-1:0] gain,
    input wire [3*KINV_W-1:0] level_scale,
    output reg [12*LLR_W-1:0] llr
);

  `include "kb_enums.vh"

  localparam integer DIMS = 4;
  localparam integer T_W = 14;
  localparam integer T_SHIFT = 11;
  localparam integer U_W = T_W + GAIN_W + 1;
  localparam integer V_W = U_W + 5;
  localparam integer LLR_SHIFT = 12;

  // dimension d: 0 x re, 1 x im, 2 y re, 3 y im
  wire [KINV_W-1:0] llr_kinv = level_scale[in_format*KINV_W+:KINV_W];
  wire [DIMS*T_W-1:0] llr_t;
  reg [1:0] llr_s2_format;
  reg [DIMS*T_W-1:0] llr_s2_t;

  genvar k;
  generate
    for (k = 0; k < DIMS; k = k + 1) begin : g_level
      wire signed [SYM_W-1:0] value;
      wire [SYM_W+KINV_W:0] product;
      /* verilator lint_off UNUSEDSIGNAL */
      wire sat;
      /* verilator lint_on UNUSEDSIGNAL */
      if (k < 2) begin : g_x
        assign value = in_x[(k%2)*SYM_W+:SYM_W];
      end else begin : g_y
        assign value = in_y[(k%2)*SYM_W+:SYM_W];
      end
      assign product = value * $signed({1'b0, llr_kinv});
      kb_round_sat #(
          .IN_W (SYM_W + KINV_W + 1),
          .OUT_W(T_W),
          .SHIFT(T_SHIFT)
      ) u_round (
          .din (product),
          .dout(llr_t[k*T_W+:T_W]),
          .sat (sat)
      );
    end
  endgenerate

  always @(posedge clk) begin
    llr_s2_t <= llr_t;
    llr_s2_format <= in_format;
  end

  // region and the product with the gain
  wire [GAIN_W-1:0] llr_gain = gain[llr_s2_format*GAIN_W+:GAIN_W];
  reg [DIMS*U_W-1:0] llr_u;
  reg [DIMS*3-1:0] llr_region;
  reg [DIMS*U_W-1:0] llr_s3_u;
  reg [DIMS*3-1:0] llr_s3_region;
  reg [1:0] llr_s3_format;
  reg [GAIN_W-1:0] llr_s3_gain;

  generate
    for (k = 0; k < DIMS; k = k + 1) begin : g_region
      wire signed [T_W-1:0] t = llr_s2_t[k*T_W+:T_W];
      reg signed  [T_W+1:0] shifted;

      always @(*) begin
        llr_u[k*U_W+:U_W] = t * $signed({1'b0, llr_gain});
        case (llr_s2_format)
          FMT_QPSK:  shifted = ($signed({t[T_W-1], t[T_W-1], t}) + 16'sd512) >>> 9;
          FMT_QAM16: shifted = ($signed({t[T_W-1], t[T_W-1], t}) + 16'sd1024) >>> 9;
          default:   shifted = ($signed({t[T_W-1], t[T_W-1], t}) + 16'sd2048) >>> 9;
        endcase
        if (shifted < 0) llr_region[k*3+:3] = 3'd0;
        else if (llr_s2_format == FMT_QPSK && shifted > 1) llr_region[k*3+:3] = 3'd1;
        else if (llr_s2_format == FMT_QAM16 && shifted > 3) llr_region[k*3+:3] = 3'd3;
        else if (shifted > 7) llr_region[k*3+:3] = 3'd7;
        else llr_region[k*3+:3] = shifted[2:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    llr_s3_u <= llr_u;
    llr_s3_region <= llr_region;
    llr_s3_format <= llr_s2_format;
    llr_s3_gain <= llr_gain;
  end

  // slope and offset of each bit's max-log metric, per format, region and bit
  function automatic [7:0] coef;
    input [1:0] fmt;
    input [2:0] region;
    input [1:0] bit_index;
    reg signed [3:0] slope;
    reg signed [3:0] offset;
    begin
      slope  = 4'sd0;
      offset = 4'sd0;
      case (fmt)
        FMT_QPSK: begin
          slope = 4'sd1;
        end
        FMT_QAM16: begin
          case ({
            region[1:0], bit_index[0]
          })
            3'b000:  {slope, offset} = {4'sd2, 4'sd1};
            3'b001:  {slope, offset} = {-4'sd1, -4'sd1};
            3'b010:  {slope, offset} = {4'sd1, 4'sd0};
            3'b011:  {slope, offset} = {-4'sd1, -4'sd1};
            3'b100:  {slope, offset} = {4'sd1, 4'sd0};
            3'b101:  {slope, offset} = {4'sd1, -4'sd1};
            3'b110:  {slope, offset} = {4'sd2, -4'sd1};
            default: {slope, offset} = {4'sd1, -4'sd1};
          endcase
        end
        default: begin
          case ({
            region, bit_index
          })
            5'b000_00: {slope, offset} = {4'sd4, 4'sd6};
            5'b000_01: {slope, offset} = {-4'sd2, -4'sd5};
            5'b000_10: {slope, offset} = {-4'sd1, -4'sd3};
            5'b001_00: {slope, offset} = {4'sd3, 4'sd3};
            5'b001_01: {slope, offset} = {-4'sd1, -4'sd2};
            5'b001_10: {slope, offset} = {-4'sd1, -4'sd3};
            5'b010_00: {slope, offset} = {4'sd2, 4'sd1};
            5'b010_01: {slope, offset} = {-4'sd1, -4'sd2};
            5'b010_10: {slope, offset} = {4'sd1, 4'sd1};
            5'b011_00: {slope, offset} = {4'sd1, 4'sd0};
            5'b011_01: {slope, offset} = {-4'sd2, -4'sd3};
            5'b011_10: {slope, offset} = {4'sd1, 4'sd1};
            5'b100_00: {slope, offset} = {4'sd1, 4'sd0};
            5'b100_01: {slope, offset} = {4'sd2, -4'sd3};
            5'b100_10: {slope, offset} = {-4'sd1, 4'sd1};
            5'b101_00: {slope, offset} = {4'sd2, -4'sd1};
            5'b101_01: {slope, offset} = {4'sd1, -4'sd2};
            5'b101_10: {slope, offset} = {-4'sd1, 4'sd1};
            5'b110_00: {slope, offset} = {4'sd3, -4'sd3};
            5'b110_01: {slope, offset} = {4'sd1, -4'sd2};
            5'b110_10: {slope, offset} = {4'sd1, -4'sd3};
            5'b111_00: {slope, offset} = {4'sd4, -4'sd6};
            5'b111_01: {slope, offset} = {4'sd2, -4'sd5};
            default:   {slope, offset} = {4'sd1, -4'sd3};
          endcase
        end
      endcase
      coef = {offset, slope};
    end
  endfunction

  // llr = (slope * u + offset * 512 * gain) / 2^12, rounded and saturated
  // metric 3*d+b is bit b of dimension d, and the format places it
  reg [DIMS*3*V_W-1:0] llr_all;
  reg [DIMS*3-1:0] llr_all_up;

  generate
    for (k = 0; k < DIMS * 3; k = k + 1) begin : g_metric
      localparam integer BIT_INDEX = k % 3;
      reg [7:0] pair;
      reg signed [3:0] slope;
      reg signed [3:0] offset;

      always @(*) begin
        pair = coef(llr_s3_format, llr_s3_region[(k/3)*3+:3], BIT_INDEX[1:0]);
        slope = pair[3:0];
        offset = pair[7:4];
        llr_all[k*V_W+:V_W] = slope * $signed(llr_s3_u[(k/3)*U_W+:U_W]) + offset * $signed({1'b0, llr_s3_gain, 9'd0});
        // Sign of a metric that rounds to zero. A part exactly on a boundary
        // belongs to the upper region, whose metric has the sign of the slope.
        llr_all_up[k] = ~llr_all[k*V_W+V_W-1] & ((|llr_all[k*V_W+:LLR_SHIFT]) | ~slope[3]);
      end
    end
  endgenerate

  // each format takes its bits in the order of the word
  reg [12*V_W-1:0] llr_metric;
  reg [11:0] llr_up;
  reg [11:0] llr_used;

  generate
    for (k = 0; k < 12; k = k + 1) begin : g_place
      localparam integer QPSK_PICK = (k % 4) * 3;
      localparam integer QAM16_PICK = (k / 2) % 4 * 3 + k % 2;
      localparam integer QAM64_PICK = k;

      always @(*) begin
        case (llr_s3_format)
          FMT_QPSK: begin
            llr_metric[k*V_W+:V_W] = llr_all[QPSK_PICK*V_W+:V_W];
            llr_up[k] = llr_all_up[QPSK_PICK];
            llr_used[k] = k < 4;
          end
          FMT_QAM16: begin
            llr_metric[k*V_W+:V_W] = llr_all[QAM16_PICK*V_W+:V_W];
            llr_up[k] = llr_all_up[QAM16_PICK];
            llr_used[k] = k < 8;
          end
          default: begin
            llr_metric[k*V_W+:V_W] = llr_all[QAM64_PICK*V_W+:V_W];
            llr_up[k] = llr_all_up[QAM64_PICK];
            llr_used[k] = 1'b1;
          end
        endcase
      end
    end
  endgenerate

  generate
    for (k = 0; k < 12; k = k + 1) begin : g_llr
      wire [LLR_W-1:0] rounded;
      /* verilator lint_off UNUSEDSIGNAL */
      wire sat;
      /* verilator lint_on UNUSEDSIGNAL */
      kb_round_sat #(
          .IN_W (V_W),
          .OUT_W(LLR_W),
          .SHIFT(LLR_SHIFT)
      ) u_round (
          .din (llr_metric[k*V_W+:V_W]),
          .dout(rounded),
          .sat (sat)
      );
      // A payload LLR is never zero, because the decoder would take it as an
      // erasure. A metric from -2048 to 2047 rounds to zero and leaves as +1
      // or -1 instead, decided from its top bits beside the rounding adder.
      wire [V_W-LLR_SHIFT:0] top = llr_metric[k*V_W+LLR_SHIFT-1+:V_W-LLR_SHIFT+1];
      wire near_zero = (&top) | ~(|top);
      wire [LLR_W-1:0] signed_llr = !near_zero ? rounded : llr_up[k] ? {{(LLR_W - 1) {1'b0}}, 1'b1} : {LLR_W{1'b1}};

      always @(posedge clk) begin
        llr[k*LLR_W+:LLR_W] <= llr_used[k] ? signed_llr : {LLR_W{1'b0}};
      end
    end
  endgenerate

endmodule
