module kb_ea_pow_sq #(
    parameter integer ERR_W = 16,
    parameter integer ERR_FRAC = 11,
    parameter integer POW_W = 12,
    parameter integer POW_FRAC = 8
) (
    input wire clk,
    input wire [2*ERR_W-1:0] in_err,
    output reg [4*POW_W-1:0] out_sq
);

  localparam integer SQ_W = 2 * POW_W;

  // Every cross product a_i a_j of i < j appears twice in a full multiplier, so the row of bit i
  // adds it once at weight 2^(i+j+1) and a_i itself at 2^(2i). This halves the partial products.
  function [SQ_W-1:0] square;
    input [POW_W-1:0] value;
    reg [SQ_W-1:0] row;
    integer i;
    begin
      square = {SQ_W{1'b0}};
      for (i = 0; i < POW_W; i = i + 1) begin
        row = {{(SQ_W - POW_W - 2) {1'b0}}, value >> (i + 1), 2'b01} << (2 * i);
        square = square + (row & {SQ_W{value[i]}});
      end
    end
  endfunction

  // rounding to the power word
  wire signed [POW_W-1:0] ea_pow_re;
  wire signed [POW_W-1:0] ea_pow_im;
  // saturation of this copy is of no interest, the error itself is checked upstream
  /* verilator lint_off UNUSEDSIGNAL */
  wire ea_pow_sat_re;
  wire ea_pow_sat_im;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_round_sat #(
      .IN_W (ERR_W),
      .OUT_W(POW_W),
      .SHIFT(ERR_FRAC - POW_FRAC)
  ) u_round_re (
      .din (in_err[ERR_W-1:0]),
      .dout(ea_pow_re),
      .sat (ea_pow_sat_re)
  );

  kb_round_sat #(
      .IN_W (ERR_W),
      .OUT_W(POW_W),
      .SHIFT(ERR_FRAC - POW_FRAC)
  ) u_round_im (
      .din (in_err[2*ERR_W-1:ERR_W]),
      .dout(ea_pow_im),
      .sat (ea_pow_sat_im)
  );

  // magnitudes, where the most negative word becomes 2^(POW_W-1)
  wire [POW_W-1:0] ea_pow_abs_re = ea_pow_re[POW_W-1] ? -ea_pow_re : ea_pow_re;
  wire [POW_W-1:0] ea_pow_abs_im = ea_pow_im[POW_W-1] ? -ea_pow_im : ea_pow_im;

  // squares, real part in the low word
  always @(posedge clk) begin
    out_sq[SQ_W-1:0] <= square(ea_pow_abs_re);
    out_sq[2*SQ_W-1:SQ_W] <= square(ea_pow_abs_im);
  end

endmodule
