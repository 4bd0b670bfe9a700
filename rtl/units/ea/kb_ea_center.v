module kb_ea_center (
    clk,
    rst_n,
    cfg_center_win,
    fs_lock,
    pass_start,
    pass_shifted,
    stale,
    taps_valid,
    taps_last,
    taps_near,
    span_low,
    span_high,
    shift,
    center_fault,
    moments_valid
);

  `include "kb_widths.vh"

  localparam integer CW = FFT_W;
  localparam integer NEAR = 32;
  localparam integer GROUPS = 4;
  localparam integer GROUP = NEAR / GROUPS;
  localparam integer EN_W = 24;
  localparam integer E_W = 32;
  localparam integer M1_W = 36;
  localparam integer SPAN_W = 6;
  localparam integer WIN_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [WIN_W-1:0] cfg_center_win;
  input wire fs_lock;
  input wire pass_start;
  input wire pass_shifted;
  input wire stale;
  input wire taps_valid;
  input wire taps_last;
  input wire [NEAR*2*CW-1:0] taps_near;
  input wire [SPAN_W-1:0] span_low;
  input wire [SPAN_W-1:0] span_high;
  output wire [1:0] shift;
  output reg center_fault;
  output reg moments_valid;

  wire signed [SPAN_W-1:0] ea_center_low = span_low;
  wire signed [SPAN_W-1:0] ea_center_high = span_high;

  // tap energy inside the span, energy below 2^-17 is dropped
  wire [EN_W-1:0] ea_center_tap_energy[0:NEAR-1];
  reg ea_center_valid1;
  reg ea_center_last1;
  wire signed [31:0] ea_center_low32 = {{(32 - SPAN_W) {ea_center_low[SPAN_W-1]}}, ea_center_low};
  wire signed [31:0] ea_center_high32 = {
    {(32 - SPAN_W) {ea_center_high[SPAN_W-1]}}, ea_center_high
  };

  genvar t;

  generate
    for (t = 0; t < NEAR; t = t + 1) begin : g_tap
      wire in_span = t - NEAR / 2 >= ea_center_low32 && t - NEAR / 2 <= ea_center_high32;

      kb_ea_center_tap u_tap (
          .clk(clk),
          .tap(taps_near[2*CW*t+:2*CW]),
          .in_span(in_span),
          .energy(ea_center_tap_energy[t])
      );
    end
  endgenerate

  // moments of each group of taps
  reg [E_W-1:0] ea_center_group_e[0:GROUPS-1];
  reg signed [M1_W-1:0] ea_center_group_m1[0:GROUPS-1];
  wire [E_W-1:0] ea_center_sum_e[0:GROUPS-1];
  wire signed [M1_W-1:0] ea_center_sum_m1[0:GROUPS-1];
  reg ea_center_valid2;
  reg ea_center_last2;

  genvar g;
  genvar u;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [E_W-1:0] sum_e[0:GROUP];
      wire signed [M1_W-1:0] sum_m1[0:GROUP];

      assign sum_e[0]  = {E_W{1'b0}};
      assign sum_m1[0] = {M1_W{1'b0}};

      for (u = 0; u < GROUP; u = u + 1) begin : g_term
        localparam integer POSITION = g * GROUP + u - NEAR / 2;

        wire [EN_W-1:0] energy_tap = ea_center_tap_energy[g*GROUP+u];

        assign sum_e[u+1] = sum_e[u] + {{(E_W - EN_W) {1'b0}}, energy_tap};
        assign sum_m1[u+1] = sum_m1[u] + $signed(
            POSITION[M1_W-EN_W-2:0]
        ) * $signed(
            {1'b0, energy_tap}
        );
      end

      assign ea_center_sum_e[g]  = sum_e[GROUP];
      assign ea_center_sum_m1[g] = sum_m1[GROUP];
    end
  endgenerate

  integer h;

  always @(posedge clk) begin
    for (h = 0; h < GROUPS; h = h + 1) begin
      ea_center_group_e[h]  <= ea_center_sum_e[h];
      ea_center_group_m1[h] <= ea_center_sum_m1[h];
    end
  end

  // sums over the four W sets of the pass
  reg ea_center_valid3;
  reg ea_center_stale;
  reg [E_W-1:0] ea_center_e;
  reg signed [M1_W-1:0] ea_center_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_center_valid1 <= 1'b0;
      ea_center_last1 <= 1'b0;
      ea_center_valid2 <= 1'b0;
      ea_center_last2 <= 1'b0;
      ea_center_valid3 <= 1'b0;
      ea_center_stale <= 1'b0;
      ea_center_e <= {E_W{1'b0}};
      ea_center_m1 <= {M1_W{1'b0}};
    end else begin
      ea_center_valid1 <= taps_valid;
      ea_center_last1  <= taps_last;
      ea_center_valid2 <= ea_center_valid1;
      ea_center_last2  <= ea_center_last1;
      ea_center_valid3 <= ea_center_valid2 & ea_center_last2;

      if (pass_start) begin
        ea_center_stale <= 1'b0;
      end else if (stale) begin
        ea_center_stale <= 1'b1;
      end

      if (pass_start) begin
        ea_center_e  <= {E_W{1'b0}};
        ea_center_m1 <= {M1_W{1'b0}};
      end else if (ea_center_valid2) begin
        ea_center_e <= ea_center_e + ea_center_group_e[0] + ea_center_group_e[1] +
            ea_center_group_e[2] + ea_center_group_e[3];
        ea_center_m1 <= ea_center_m1 + ea_center_group_m1[0] + ea_center_group_m1[1] +
            ea_center_group_m1[2] + ea_center_group_m1[3];
      end
    end
  end

  // centring step and window check
  wire [M1_W-1:0] ea_center_offset = ea_center_m1[M1_W-1] ? -ea_center_m1 : ea_center_m1;
  wire [E_W+WIN_W-1:0] ea_center_limit = ea_center_e * cfg_center_win;
  wire ea_center_use = ea_center_valid3 & ~ea_center_stale & ~stale;

  // the middle of an even span is half a tap early, so the dead band is [-1.5, 0.5] taps
  wire signed [M1_W+1:0] ea_center_twice = {ea_center_m1[M1_W-1], ea_center_m1, 1'b0};
  wire signed [M1_W+1:0] ea_center_unit = {{(M1_W + 2 - E_W) {1'b0}}, ea_center_e};
  wire ea_center_early = ea_center_twice > ea_center_unit;
  wire ea_center_late = ea_center_twice < -(ea_center_unit + (ea_center_unit <<< 1));

  // a decision made before frame lock is dropped once the lock is taken, because the frame
  // synchronizer has aligned to the unshifted outputs by then.
  reg [1:0] ea_center_shift;

  assign shift = fs_lock ? 2'b00 : ea_center_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_center_shift <= 2'b00;
      center_fault <= 1'b0;
      moments_valid <= 1'b0;
    end else begin
      if (pass_start || stale) begin
        ea_center_shift <= 2'b00;
      end else if (ea_center_use && !fs_lock && !pass_shifted) begin
        if (ea_center_early) begin
          ea_center_shift <= 2'b01;
        end else if (ea_center_late) begin
          ea_center_shift <= 2'b11;
        end else begin
          ea_center_shift <= 2'b00;
        end
      end

      center_fault <= ea_center_use & fs_lock &
          ({{(E_W + WIN_W - M1_W) {1'b0}}, ea_center_offset} > ea_center_limit);

      moments_valid <= ea_center_use & ~pass_shifted;
    end
  end

endmodule
