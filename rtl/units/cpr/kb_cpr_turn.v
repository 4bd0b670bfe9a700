module kb_cpr_turn #(
    parameter integer SYM_W = 12
) (
    input wire [2*SYM_W-1:0] value,
    input wire [1:0] quadrant,
    output reg [2*SYM_W-1:0] turned
);

  localparam [SYM_W-1:0] MOST_NEGATIVE = {1'b1, {(SYM_W - 1) {1'b0}}};
  localparam [SYM_W-1:0] MOST_POSITIVE = {1'b0, {(SYM_W - 1) {1'b1}}};

  wire [SYM_W-1:0] re = value[SYM_W-1:0];
  wire [SYM_W-1:0] im = value[2*SYM_W-1:SYM_W];

  // the one value without a negative saturates
  wire [SYM_W-1:0] neg_re = (re == MOST_NEGATIVE) ? MOST_POSITIVE : -re;
  wire [SYM_W-1:0] neg_im = (im == MOST_NEGATIVE) ? MOST_POSITIVE : -im;

  // rotation by (-j)^quadrant
  always @(*) begin
    case (quadrant)
      2'd0: turned = {im, re};
      2'd1: turned = {neg_re, im};
      2'd2: turned = {neg_im, neg_re};
      default: turned = {re, neg_im};
    endcase
  end

endmodule
