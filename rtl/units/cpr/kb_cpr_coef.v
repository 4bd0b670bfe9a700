module kb_cpr_coef #(
    parameter integer LANES = 32,
    parameter integer OUT_C_W = 12,
    parameter integer PH_W = 16
) (
    input wire clk,
    input wire advance,
    input wire [32*OUT_C_W-1:0] out_cos,
    input wire [32*OUT_C_W-1:0] out_sin,
    input wire [32*PH_W-1:0] out_phase,
    input wire [LANES*5-1:0] slot_x,
    input wire [LANES*5-1:0] slot_y,
    input wire [LANES*PH_W-1:0] nco_x,
    input wire [LANES*PH_W-1:0] nco_y,
    output reg [LANES*2*OUT_C_W-1:0] coef_x,
    output reg [LANES*2*OUT_C_W-1:0] coef_y,
    output reg [LANES*PH_W-1:0] phase_x,
    output reg [LANES*PH_W-1:0] phase_y
);

  // winning coefficients and the phase to put back
  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_coef
      wire [4:0] hx = slot_x[i*5+:5];
      wire [4:0] hy = slot_y[i*5+:5];
      wire [OUT_C_W-1:0] sin_x = out_sin[hx*OUT_C_W+:OUT_C_W];
      wire [OUT_C_W-1:0] sin_y = out_sin[hy*OUT_C_W+:OUT_C_W];
      always @(posedge clk) begin
        if (advance) begin
          coef_x[i*2*OUT_C_W+:2*OUT_C_W] <= {-sin_x, out_cos[hx*OUT_C_W+:OUT_C_W]};
          coef_y[i*2*OUT_C_W+:2*OUT_C_W] <= {-sin_y, out_cos[hy*OUT_C_W+:OUT_C_W]};
          phase_x[i*PH_W+:PH_W] <= out_phase[hx*PH_W+:PH_W] + nco_x[i*PH_W+:PH_W];
          phase_y[i*PH_W+:PH_W] <= out_phase[hy*PH_W+:PH_W] + nco_y[i*PH_W+:PH_W];
        end
      end
    end
  endgenerate

endmodule
