module kb_cpr_derotate #(
    parameter integer LANES = 32,
    parameter integer SYM_W = 12,
    parameter integer OUT_C_W = 12,
    parameter integer PH_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [LANES*2*SYM_W-1:0] sym,
    input wire [LANES*2*OUT_C_W-1:0] coef,
    input wire [LANES*2-1:0] quadrant,
    input wire [LANES*PH_W-1:0] phase,
    input wire [LANES-1:0] known,
    input wire [1:0] format,
    input wire dd_in_valid,
    output reg [LANES*2*SYM_W-1:0] derotated,
    output wire dd_valid,
    output wire [LANES*2*SYM_W-1:0] dd
);

  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] dd_valid_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [SYM_W-1:0] rot_re;
      wire [SYM_W-1:0] rot_im;
      /* verilator lint_off UNUSEDSIGNAL */
      wire rot_sat;
      /* verilator lint_on UNUSEDSIGNAL */

      // winning test angle
      kb_cmul #(
          .A_W  (SYM_W),
          .B_W  (OUT_C_W),
          .P_W  (SYM_W),
          .SHIFT(OUT_C_W - 2)
      ) u_cmul (
          .clk (clk),
          .a_re(sym[i*2*SYM_W+:SYM_W]),
          .a_im(sym[i*2*SYM_W+SYM_W+:SYM_W]),
          .b_re(coef[i*2*OUT_C_W+:OUT_C_W]),
          .b_im(coef[i*2*OUT_C_W+OUT_C_W+:OUT_C_W]),
          .p_re(rot_re),
          .p_im(rot_im),
          .sat (rot_sat)
      );

      // unwrapped quadrant
      wire [2*SYM_W-1:0] turned;

      kb_cpr_turn #(
          .SYM_W(SYM_W)
      ) u_turn (
          .value({rot_im, rot_re}),
          .quadrant(quadrant[2*i+:2]),
          .turned(turned)
      );

      always @(posedge clk) begin
        derotated[i*2*SYM_W+:2*SYM_W] <= turned;
      end

      // decision tap from the earliest estimate
      kb_cpr_dd #(
          .SYM_W(SYM_W),
          .PH_W (PH_W)
      ) u_dd (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(dd_in_valid),
          .sym({rot_im, rot_re}),
          .known(known[i]),
          .format(format),
          .phase(phase[i*PH_W+:PH_W]),
          .out_valid(dd_valid_lane[i]),
          .decision(dd[i*2*SYM_W+:2*SYM_W])
      );
    end
  endgenerate

  // every lane's decision leaves on the same clock
  assign dd_valid = dd_valid_lane[0];

endmodule
