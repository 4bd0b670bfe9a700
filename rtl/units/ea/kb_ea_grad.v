module kb_ea_grad (
    clk,
    rst_n,
    in_valid,
    err_x,
    err_y,
    spec_x,
    spec_y,
    out_valid,
    grad,
    sat
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer ERR_W = 16;
  parameter integer XD_W = 8;
  parameter integer GRAD_W = 24;

  `include "kb_build.vh"

  localparam integer HALF_BUS_W = NHALF * 2 * ERR_W;
  localparam integer XD_BUS_W = NFFT * 2 * XD_W;
  localparam integer GRAD_BUS_W = 4 * NFFT * 2 * GRAD_W;
  localparam integer CONJ_W = XD_W + 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [HALF_BUS_W-1:0] err_x;
  input wire [HALF_BUS_W-1:0] err_y;
  input wire [XD_BUS_W-1:0] spec_x;
  input wire [XD_BUS_W-1:0] spec_y;
  output wire out_valid;
  output wire [GRAD_BUS_W-1:0] grad;
  output reg sat;

  reg ea_grad_valid_s1;
  reg ea_grad_valid_s2;
  wire [4*NFFT-1:0] ea_grad_sat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_grad_valid_s1 <= 1'b0;
      ea_grad_valid_s2 <= 1'b0;
      sat <= 1'b0;
    end else begin
      ea_grad_valid_s1 <= in_valid;
      ea_grad_valid_s2 <= ea_grad_valid_s1;
      sat <= ea_grad_valid_s2 & (|ea_grad_sat_s2);
    end
  end

  assign out_valid = ea_grad_valid_s2;

  // G_ab(k) = E_a(k mod N/2) * conj(X_b(k))
  genvar k;
  genvar c;
  generate
    for (k = 0; k < NFFT; k = k + 1) begin : g_bin
      for (c = 0; c < 4; c = c + 1) begin : g_set
        wire [2*ERR_W-1:0] e_bin = (c < 2) ? err_x[2*ERR_W*(k%NHALF)+:2*ERR_W] :
                                             err_y[2*ERR_W*(k%NHALF)+:2*ERR_W];
        wire [2*XD_W-1:0] x_bin = (c % 2 == 0) ? spec_x[2*XD_W*k+:2*XD_W] :
                                                 spec_y[2*XD_W*k+:2*XD_W];
        wire signed [CONJ_W-1:0] x_re = {x_bin[XD_W-1], x_bin[XD_W-1:0]};
        wire signed [CONJ_W-1:0] x_im_neg = -{x_bin[2*XD_W-1], x_bin[2*XD_W-1:XD_W]};
        localparam integer BASE = (c * NFFT + k) * 2 * GRAD_W;

        kb_cmul #(
            .A_W  (ERR_W),
            .B_W  (CONJ_W),
            .P_W  (GRAD_W),
            .SHIFT(0)
        ) u_mul (
            .clk (clk),
            .a_re(e_bin[ERR_W-1:0]),
            .a_im(e_bin[2*ERR_W-1:ERR_W]),
            .b_re(x_re),
            .b_im(x_im_neg),
            .p_re(grad[BASE+:GRAD_W]),
            .p_im(grad[BASE+GRAD_W+:GRAD_W]),
            .sat (ea_grad_sat_s2[4*k+c])
        );
      end
    end
  endgenerate

endmodule
