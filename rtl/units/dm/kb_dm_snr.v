module kb_dm_snr #(
    parameter integer LANES  = 32,
    parameter integer SYM_W  = 12,
    parameter integer GAIN_W = 16
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_count,
    input wire [LANES*2*SYM_W-1:0] in_x,
    input wire [LANES*2*SYM_W-1:0] in_y,
    input wire [LANES*2-1:0] in_tag,
    input wire [LANES*2-1:0] in_ref_x,
    input wire [LANES*2-1:0] in_ref_y,
    output wire [15:0] noise,
    output reg [7:0] pilot_bits,
    output reg [7:0] pilot_errs,
    output reg [3*GAIN_W-1:0] gain
);

  `include "kb_enums.vh"

  localparam integer GROUPS = LANES / 16;
  localparam integer ENTRIES = 2 * GROUPS;
  localparam integer DIFF_W = SYM_W + 1;
  localparam integer SQ_W = 2 * DIFF_W + 1;
  localparam integer E_W = 16;
  localparam integer SUM_W = E_W + 5;
  localparam integer CNT_W = 6;
  localparam integer ACC_W = 24;
  localparam integer SMOOTH = 8;
  localparam [ACC_W-1:0] ACC_RESET = 24'd4194304;
  localparam signed [DIFF_W-1:0] PILOT_LEVEL = 362;

  // pilot of each group of 16 lanes and its squared error
  reg [ENTRIES-1:0] snr_s1_valid;
  reg [ENTRIES*2*SYM_W-1:0] snr_s1_sym;
  reg [ENTRIES*2-1:0] snr_s1_ref;
  reg [ENTRIES*2*SYM_W-1:0] snr_pick_sym;
  reg [ENTRIES*2-1:0] snr_pick_ref;
  reg [ENTRIES-1:0] snr_pick_valid;
  reg [7:0] snr_bits;
  reg [7:0] snr_errs;
  integer g;
  integer i;
  integer e;
  reg [SYM_W-1:0] comp;

  always @(*) begin
    snr_pick_sym = {(ENTRIES * 2 * SYM_W) {1'b0}};
    snr_pick_ref = {(ENTRIES * 2) {1'b0}};
    snr_pick_valid = {ENTRIES{1'b0}};
    snr_bits = 8'd0;
    snr_errs = 8'd0;
    comp = {SYM_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = 15; i >= 0; i = i - 1) begin
        if (in_tag[(16*g+i)*2+:2] == TAG_PILOT) begin
          snr_pick_valid[2*g] = in_valid;
          snr_pick_valid[2*g+1] = in_valid;
          snr_pick_sym[(2*g)*2*SYM_W+:2*SYM_W] = in_x[(16*g+i)*2*SYM_W+:2*SYM_W];
          snr_pick_sym[(2*g+1)*2*SYM_W+:2*SYM_W] = in_y[(16*g+i)*2*SYM_W+:2*SYM_W];
          snr_pick_ref[(2*g)*2+:2] = in_ref_x[(16*g+i)*2+:2];
          snr_pick_ref[(2*g+1)*2+:2] = in_ref_y[(16*g+i)*2+:2];
        end
      end
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (in_valid && in_count && in_tag[i*2+:2] == TAG_PILOT) begin
        snr_bits = snr_bits + 8'd4;
        for (e = 0; e < 4; e = e + 1) begin
          comp = (e < 2) ? in_x[i*2*SYM_W+(e%2)*SYM_W+:SYM_W] : in_y[i*2*SYM_W+(e%2)*SYM_W+:SYM_W];
          if (comp[SYM_W-1] != ((e < 2) ? in_ref_x[i*2+(e%2)] : in_ref_y[i*2+(e%2)])) begin
            snr_errs = snr_errs + 8'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    snr_s1_sym <= snr_pick_sym;
    snr_s1_ref <= snr_pick_ref;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_s1_valid <= {ENTRIES{1'b0}};
      pilot_bits   <= 8'd0;
      pilot_errs   <= 8'd0;
    end else begin
      snr_s1_valid <= snr_pick_valid;
      pilot_bits   <= snr_bits;
      pilot_errs   <= snr_errs;
    end
  end

  // squared distance to the known point in 2^-16, clipped at one
  reg [SUM_W-1:0] snr_sum;
  reg [CNT_W-1:0] snr_count;
  reg signed [DIFF_W-1:0] dre;
  reg signed [DIFF_W-1:0] dim;
  reg [SQ_W-1:0] square;
  reg [SQ_W-1:0] rounded;

  always @(*) begin
    snr_sum   = {SUM_W{1'b0}};
    snr_count = {CNT_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      dre = $signed(snr_s1_sym[e*2*SYM_W+:SYM_W]) - (snr_s1_ref[2*e] ? -PILOT_LEVEL : PILOT_LEVEL);
      dim = $signed(snr_s1_sym[e*2*SYM_W+SYM_W+:SYM_W]) -
          (snr_s1_ref[2*e+1] ? -PILOT_LEVEL : PILOT_LEVEL);
      square = dre * dre + dim * dim;
      rounded = (square + 2) >> 2;
      if (snr_s1_valid[e]) begin
        snr_sum = snr_sum + {{(SUM_W - E_W) {1'b0}}, (rounded > 65535) ? 16'hFFFF : rounded[E_W-1:0]};
        snr_count = snr_count + 1'b1;
      end
    end
  end

  reg [SUM_W-1:0] snr_s2_sum;
  reg [CNT_W-1:0] snr_s2_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_s2_sum   <= {SUM_W{1'b0}};
      snr_s2_count <= {CNT_W{1'b0}};
    end else begin
      snr_s2_sum   <= snr_sum;
      snr_s2_count <= snr_count;
    end
  end

  // smoothing over 2^SMOOTH pilots, two words per update
  reg snr_phase;
  reg [SUM_W:0] snr_pair_sum;
  reg [CNT_W:0] snr_pair_count;
  reg [SUM_W:0] snr_u1_sum;
  reg [ACC_W+CNT_W:0] snr_u1_prod;
  reg snr_u1_valid;
  reg [ACC_W-1:0] snr_acc;
  wire signed [ACC_W+CNT_W+2:0] snr_delta = $signed(
      {2'b00, snr_u1_sum, 8'd0}
  ) - $signed(
      {2'b00, snr_u1_prod}
  );
  wire signed [ACC_W+CNT_W+2:0] snr_step = snr_delta >>> SMOOTH;
  wire signed [ACC_W+CNT_W+2:0] snr_next = $signed({{(CNT_W + 3) {1'b0}}, snr_acc}) + snr_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_phase <= 1'b0;
      snr_pair_sum <= {(SUM_W + 1) {1'b0}};
      snr_pair_count <= {(CNT_W + 1) {1'b0}};
      snr_u1_sum <= {(SUM_W + 1) {1'b0}};
      snr_u1_prod <= {(ACC_W + CNT_W + 1) {1'b0}};
      snr_u1_valid <= 1'b0;
      snr_acc <= ACC_RESET;
    end else begin
      snr_phase <= ~snr_phase;
      snr_u1_valid <= snr_phase;
      if (!snr_phase) begin
        snr_pair_sum   <= {1'b0, snr_s2_sum};
        snr_pair_count <= {1'b0, snr_s2_count};
      end else begin
        snr_u1_sum <= snr_pair_sum + {1'b0, snr_s2_sum};
        snr_u1_prod <= {{(ACC_W) {1'b0}}, snr_pair_count + {1'b0, snr_s2_count}} * {{(CNT_W + 1) {1'b0}}, snr_acc};
      end
      if (snr_u1_valid) begin
        snr_acc <= snr_next[ACC_W+CNT_W+2] ? {ACC_W{1'b0}} : snr_next[ACC_W-1:0];
      end
    end
  end

  assign noise = snr_acc[ACC_W-1:ACC_W-16];

  // gain a^2 / noise per format through a reciprocal table
  localparam [15:0] A2_QPSK = 16'd32768;
  localparam [15:0] A2_16 = 16'd6554;
  localparam [15:0] A2_64 = 16'd1560;

  // 2^15 / (1 + (m + 0.5) / 32), rounded: the reciprocal at the middle of mantissa bin m
  function integer recip_value;
    input integer m;
    begin
      recip_value = ((1 << 22) / (65 + 2 * m) + 1) / 2;
    end
  endfunction

  wire [32*16-1:0] snr_recip_table;

  genvar r;
  generate
    for (r = 0; r < 32; r = r + 1) begin : g_recip
      localparam integer VALUE = recip_value(r);
      assign snr_recip_table[r*16+:16] = VALUE[15:0];
    end
  endgenerate

  reg  [ 3:0] snr_t1_exp;
  reg  [ 4:0] snr_t1_mant;
  reg  [ 3:0] snr_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [15:0] snr_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] snr_noise_min = (noise == 16'd0) ? 16'd1 : noise;

  always @(*) begin
    snr_exp = 4'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if (snr_noise_min[i]) snr_exp = i[3:0];
    end
    snr_norm = snr_noise_min << (4'd15 - snr_exp);
  end

  always @(posedge clk) begin
    snr_t1_exp  <= snr_exp;
    snr_t1_mant <= snr_norm[14:10];
  end

  reg [ 3:0] snr_t2_exp;
  reg [31:0] snr_t2_prod[0:2];

  always @(posedge clk) begin
    snr_t2_exp <= snr_t1_exp;
    snr_t2_prod[0] <= A2_QPSK * snr_recip_table[snr_t1_mant*16+:16];
    snr_t2_prod[1] <= A2_16 * snr_recip_table[snr_t1_mant*16+:16];
    snr_t2_prod[2] <= A2_64 * snr_recip_table[snr_t1_mant*16+:16];
  end

  genvar f;
  generate
    for (f = 0; f < 3; f = f + 1) begin : g_gain
      wire [31:0] half_step = snr_t2_prod[f] >> (5'd6 + {1'b0, snr_t2_exp});
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GAIN_W:0] rounded_gain;
      wire sat;
      /* verilator lint_on UNUSEDSIGNAL */
      kb_round_sat #(
          .IN_W (33),
          .OUT_W(GAIN_W + 1),
          .SHIFT(1)
      ) u_round (
          .din ({1'b0, half_step}),
          .dout(rounded_gain),
          .sat (sat)
      );
      always @(posedge clk) begin
        gain[f*GAIN_W+:GAIN_W] <= rounded_gain[GAIN_W-1:0];
      end
    end
  endgenerate

endmodule
