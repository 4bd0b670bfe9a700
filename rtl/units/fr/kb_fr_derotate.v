module kb_fr_derotate #(
    parameter integer SYM_W = 12,
    parameter integer PHASOR_W = 14,
    parameter integer PHASOR_FRAC = 12
) (
    input wire clk,
    input wire [16-1:0] phase,
    input wire neg_x,
    input wire neg_y,
    input wire [2*SYM_W-1:0] in_x,
    input wire [2*SYM_W-1:0] in_y,
    output wire [2*SYM_W-1:0] out_x,
    output wire [2*SYM_W-1:0] out_y
);

  wire signed [PHASOR_W-1:0] rot_re;
  wire signed [PHASOR_W-1:0] rot_im;
  // unit-power symbols and a unit phasor stay inside the output range
  /* verilator lint_off UNUSEDSIGNAL */
  wire sat_x;
  wire sat_y;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_fr_phasor #(
      .PHASOR_W(PHASOR_W)
  ) u_phasor (
      .clk(clk),
      .phase(phase),
      .out_re(rot_re),
      .out_im(rot_im)
  );

  kb_cmul #(
      .A_W  (SYM_W),
      .B_W  (PHASOR_W),
      .P_W  (SYM_W),
      .SHIFT(PHASOR_FRAC)
  ) u_rot_x (
      .clk (clk),
      .a_re(in_x[0+:SYM_W]),
      .a_im(in_x[SYM_W+:SYM_W]),
      .b_re(rot_re),
      .b_im(neg_x ? -rot_im : rot_im),
      .p_re(out_x[0+:SYM_W]),
      .p_im(out_x[SYM_W+:SYM_W]),
      .sat (sat_x)
  );

  kb_cmul #(
      .A_W  (SYM_W),
      .B_W  (PHASOR_W),
      .P_W  (SYM_W),
      .SHIFT(PHASOR_FRAC)
  ) u_rot_y (
      .clk (clk),
      .a_re(in_y[0+:SYM_W]),
      .a_im(in_y[SYM_W+:SYM_W]),
      .b_re(rot_re),
      .b_im(neg_y ? -rot_im : rot_im),
      .p_re(out_y[0+:SYM_W]),
      .p_im(out_y[SYM_W+:SYM_W]),
      .sat (sat_y)
  );

endmodule
