module kb_fs_corr_lane #(
    parameter integer SYM_W = 12,
    parameter integer D_W = 10,
    parameter integer D_SHIFT = 12
) (
    input wire clk,
    input wire [2*SYM_W-1:0] in_cur,
    input wire [2*SYM_W-1:0] in_old,
    output wire [2*D_W-1:0] out_diff,
    output reg [2*SYM_W-1:0] out_pwr
);

  wire signed [SYM_W-1:0] cur_re = in_cur[SYM_W-1:0];
  wire signed [SYM_W-1:0] cur_im = in_cur[2*SYM_W-1:SYM_W];
  wire signed [SYM_W-1:0] old_re = in_old[SYM_W-1:0];
  wire signed [SYM_W-1:0] old_im = in_old[2*SYM_W-1:SYM_W];
  wire [D_W-1:0] d_re;
  wire [D_W-1:0] d_im;
  // the saturation flag is not needed for detection
  /* verilator lint_off UNUSEDSIGNAL */
  wire d_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  // differential product with the symbol before
  kb_cmul #(
      .A_W  (SYM_W),
      .B_W  (SYM_W + 1),
      .P_W  (D_W),
      .SHIFT(D_SHIFT)
  ) u_diff (
      .clk (clk),
      .a_re(cur_re),
      .a_im(cur_im),
      .b_re({old_re[SYM_W-1], old_re}),
      .b_im(-{old_im[SYM_W-1], old_im}),
      .p_re(d_re),
      .p_im(d_im),
      .sat (d_sat)
  );

  assign out_diff = {d_im, d_re};

  // symbol power
  reg signed [2*SYM_W-1:0] sq_re_s1;
  reg signed [2*SYM_W-1:0] sq_im_s1;

  always @(posedge clk) begin
    sq_re_s1 <= cur_re * cur_re;
    sq_im_s1 <= cur_im * cur_im;
    out_pwr  <= sq_re_s1 + sq_im_s1;
  end

endmodule
