(* blackbox *)
module kb_cpr_angles #(
    parameter integer ANGLE_W = 6,
    parameter integer BPS_C_W = 9,
    parameter integer OUT_C_W = 12,
    parameter integer PH_W = 16
) (
    input wire [ANGLE_W-1:0] angles,
    output wire [15*BPS_C_W-1:0] bps_cos,
    output wire [15*BPS_C_W-1:0] bps_sin,
    output wire [32*OUT_C_W-1:0] out_cos,
    output wire [32*OUT_C_W-1:0] out_sin,
    output wire [32*PH_W-1:0] phase
);
endmodule
