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

  localparam integer B_MIN = 8;
  localparam integer B_MAX = 32;
  localparam integer B_COUNT = B_MAX - B_MIN + 1;
  localparam integer BPS_C_FRAC = BPS_C_W - 2;
  localparam integer OUT_C_FRAC = OUT_C_W - 2;
  localparam real QUARTER_PI = 0.7853981633974483;

  // slot h: 0 is -pi/4, 1..15 are -m(16-h), 16 is zero, 17..31 are +m(h-16)
  function integer slot_n;
    input integer h;
    input integer b;
    integer odd;
    begin
      odd = b % 2;
      if (h == 0) slot_n = -b;
      else if (h < 16) slot_n = -(2 * (16 - h) - odd);
      else if (h == 16) slot_n = 0;
      else slot_n = 2 * (h - 16) - odd;
    end
  endfunction

  localparam [ANGLE_W-1:0] B_MIN_W = B_MIN[ANGLE_W-1:0];
  localparam [ANGLE_W-1:0] B_MAX_W = B_MAX[ANGLE_W-1:0];

  wire [ANGLE_W-1:0] angles_clamped = (angles < B_MIN_W) ? B_MIN_W :
      (angles > B_MAX_W) ? B_MAX_W : angles;
  wire [ANGLE_W-1:0] angles_index = angles_clamped - B_MIN_W;

  genvar h;
  genvar b;
  generate
    for (h = 1; h < 16; h = h + 1) begin : g_bps
      wire [B_COUNT*BPS_C_W-1:0] cos_table;
      wire [B_COUNT*BPS_C_W-1:0] sin_table;
      for (b = B_MIN; b <= B_MAX; b = b + 1) begin : g_b
        localparam integer M = slot_n(16 + h, b);
        localparam integer COS_VALUE = $rtoi(
            $floor($cos(QUARTER_PI * M / b) * (2.0 ** BPS_C_FRAC) + 0.5)
        );
        localparam integer SIN_VALUE = $rtoi(
            $floor($sin(QUARTER_PI * M / b) * (2.0 ** BPS_C_FRAC) + 0.5)
        );
        assign cos_table[(b-B_MIN)*BPS_C_W+:BPS_C_W] = COS_VALUE[BPS_C_W-1:0];
        assign sin_table[(b-B_MIN)*BPS_C_W+:BPS_C_W] = SIN_VALUE[BPS_C_W-1:0];
      end
      assign bps_cos[(h-1)*BPS_C_W+:BPS_C_W] = cos_table[angles_index*BPS_C_W+:BPS_C_W];
      assign bps_sin[(h-1)*BPS_C_W+:BPS_C_W] = sin_table[angles_index*BPS_C_W+:BPS_C_W];
    end

    for (h = 0; h < 32; h = h + 1) begin : g_out
      wire [B_COUNT*OUT_C_W-1:0] cos_table;
      wire [B_COUNT*OUT_C_W-1:0] sin_table;
      wire [B_COUNT*PH_W-1:0] phase_table;
      for (b = B_MIN; b <= B_MAX; b = b + 1) begin : g_b
        localparam integer N = slot_n(h, b);
        localparam integer COS_VALUE = $rtoi(
            $floor($cos(QUARTER_PI * N / b) * (2.0 ** OUT_C_FRAC) + 0.5)
        );
        localparam integer SIN_VALUE = $rtoi(
            $floor($sin(QUARTER_PI * N / b) * (2.0 ** OUT_C_FRAC) + 0.5)
        );
        localparam integer PHASE_VALUE = $rtoi($floor((2.0 ** (PH_W - 3)) * N / b + 0.5));
        assign cos_table[(b-B_MIN)*OUT_C_W+:OUT_C_W] = COS_VALUE[OUT_C_W-1:0];
        assign sin_table[(b-B_MIN)*OUT_C_W+:OUT_C_W] = SIN_VALUE[OUT_C_W-1:0];
        assign phase_table[(b-B_MIN)*PH_W+:PH_W] = PHASE_VALUE[PH_W-1:0];
      end
      assign out_cos[h*OUT_C_W+:OUT_C_W] = cos_table[angles_index*OUT_C_W+:OUT_C_W];
      assign out_sin[h*OUT_C_W+:OUT_C_W] = sin_table[angles_index*OUT_C_W+:OUT_C_W];
      assign phase[h*PH_W+:PH_W] = phase_table[angles_index*PH_W+:PH_W];
    end
  endgenerate

endmodule
