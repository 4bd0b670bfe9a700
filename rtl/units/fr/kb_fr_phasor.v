module kb_fr_phasor #(
    parameter integer PHASOR_W = 14
) (
    input wire clk,
    input wire [16-1:0] phase,
    output reg signed [PHASOR_W-1:0] out_re,
    output reg signed [PHASOR_W-1:0] out_im
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STEP_W = 16;
  localparam integer PROD_W = PHASOR_W + STEP_W + 1;
  localparam integer STEP_SHIFT = 21;

  // sin(2 pi j / 256) in units of 2^-12, generated table
  function automatic [PHASOR_W-1:0] quarter_sine;
    input [6:0] index;
    begin
      case (index)
        7'd0: quarter_sine = 14'd0;
        7'd1: quarter_sine = 14'd101;
        7'd2: quarter_sine = 14'd201;
        7'd3: quarter_sine = 14'd301;
        7'd4: quarter_sine = 14'd401;
        7'd5: quarter_sine = 14'd501;
        7'd6: quarter_sine = 14'd601;
        7'd7: quarter_sine = 14'd700;
        7'd8: quarter_sine = 14'd799;
        7'd9: quarter_sine = 14'd897;
        7'd10: quarter_sine = 14'd995;
        7'd11: quarter_sine = 14'd1092;
        7'd12: quarter_sine = 14'd1189;
        7'd13: quarter_sine = 14'd1285;
        7'd14: quarter_sine = 14'd1380;
        7'd15: quarter_sine = 14'd1474;
        7'd16: quarter_sine = 14'd1567;
        7'd17: quarter_sine = 14'd1660;
        7'd18: quarter_sine = 14'd1751;
        7'd19: quarter_sine = 14'd1842;
        7'd20: quarter_sine = 14'd1931;
        7'd21: quarter_sine = 14'd2019;
        7'd22: quarter_sine = 14'd2106;
        7'd23: quarter_sine = 14'd2191;
        7'd24: quarter_sine = 14'd2276;
        7'd25: quarter_sine = 14'd2359;
        7'd26: quarter_sine = 14'd2440;
        7'd27: quarter_sine = 14'd2520;
        7'd28: quarter_sine = 14'd2598;
        7'd29: quarter_sine = 14'd2675;
        7'd30: quarter_sine = 14'd2751;
        7'd31: quarter_sine = 14'd2824;
        7'd32: quarter_sine = 14'd2896;
        7'd33: quarter_sine = 14'd2967;
        7'd34: quarter_sine = 14'd3035;
        7'd35: quarter_sine = 14'd3102;
        7'd36: quarter_sine = 14'd3166;
        7'd37: quarter_sine = 14'd3229;
        7'd38: quarter_sine = 14'd3290;
        7'd39: quarter_sine = 14'd3349;
        7'd40: quarter_sine = 14'd3406;
        7'd41: quarter_sine = 14'd3461;
        7'd42: quarter_sine = 14'd3513;
        7'd43: quarter_sine = 14'd3564;
        7'd44: quarter_sine = 14'd3612;
        7'd45: quarter_sine = 14'd3659;
        7'd46: quarter_sine = 14'd3703;
        7'd47: quarter_sine = 14'd3745;
        7'd48: quarter_sine = 14'd3784;
        7'd49: quarter_sine = 14'd3822;
        7'd50: quarter_sine = 14'd3857;
        7'd51: quarter_sine = 14'd3889;
        7'd52: quarter_sine = 14'd3920;
        7'd53: quarter_sine = 14'd3948;
        7'd54: quarter_sine = 14'd3973;
        7'd55: quarter_sine = 14'd3996;
        7'd56: quarter_sine = 14'd4017;
        7'd57: quarter_sine = 14'd4036;
        7'd58: quarter_sine = 14'd4052;
        7'd59: quarter_sine = 14'd4065;
        7'd60: quarter_sine = 14'd4076;
        7'd61: quarter_sine = 14'd4085;
        7'd62: quarter_sine = 14'd4091;
        7'd63: quarter_sine = 14'd4095;
        7'd64: quarter_sine = 14'd4096;
        default: quarter_sine = 14'd0;
      endcase
    end
  endfunction

  // coarse angle from the table, by quadrant
  wire [1:0] quadrant = phase[PH_W-1-:2];
  wire [6:0] fine_index = {1'b0, phase[PH_W-3-:6]};
  wire [PHASOR_W-1:0] sine_up = quarter_sine(fine_index);
  wire [PHASOR_W-1:0] sine_down = quarter_sine(7'd64 - fine_index);
  reg signed [PHASOR_W-1:0] phasor_cos_s1;
  reg signed [PHASOR_W-1:0] phasor_sin_s1;
  reg [STEP_W-1:0] phasor_step_s1;

  always @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        phasor_cos_s1 <= sine_down;
        phasor_sin_s1 <= sine_up;
      end
      2'd1: begin
        phasor_cos_s1 <= -sine_up;
        phasor_sin_s1 <= sine_down;
      end
      2'd2: begin
        phasor_cos_s1 <= -sine_down;
        phasor_sin_s1 <= -sine_up;
      end
      default: begin
        phasor_cos_s1 <= sine_up;
        phasor_sin_s1 <= -sine_down;
      end
    endcase
    // 2 pi / 65536 is taken as 201 / 2^21 so that the step needs no divider
    phasor_step_s1 <= {8'd0, phase[7:0]} * 16'd201;
  end

  // first-order correction for the low phase bits
  reg signed [  PROD_W-1:0] phasor_cos_step_s2;
  reg signed [  PROD_W-1:0] phasor_sin_step_s2;
  reg signed [PHASOR_W-1:0] phasor_cos_s2;
  reg signed [PHASOR_W-1:0] phasor_sin_s2;

  always @(posedge clk) begin
    phasor_cos_step_s2 <= phasor_cos_s1 * $signed({1'b0, phasor_step_s1});
    phasor_sin_step_s2 <= phasor_sin_s1 * $signed({1'b0, phasor_step_s1});
    phasor_cos_s2 <= phasor_cos_s1;
    phasor_sin_s2 <= phasor_sin_s1;
  end

  // the conjugate of exp(j theta) derotates
  wire signed [PROD_W-1:0] half = {{(PROD_W - STEP_SHIFT) {1'b0}}, 1'b1, {(STEP_SHIFT - 1) {1'b0}}};
  // the corrections stay below 2^7, so only the low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] sin_term = (phasor_sin_step_s2 + half) >>> STEP_SHIFT;
  wire signed [PROD_W-1:0] cos_term = (phasor_cos_step_s2 + half) >>> STEP_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    out_re <= phasor_cos_s2 - sin_term[PHASOR_W-1:0];
    out_im <= -(phasor_sin_s2 + cos_term[PHASOR_W-1:0]);
  end

endmodule
