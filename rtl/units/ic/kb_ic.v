module kb_ic (
    clk,
    rst_n,
    run,
    cfg_skew_int,
    cfg_skew_frac,
    cfg_dc_shift,
    cfg_agc_shift,
    cfg_gs_shift,
    adc_valid,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    ic_valid,
    ic_x,
    ic_y,
    ic_underrun,
    ic_sat,
    ic_ready
);

  parameter integer SYMS_PER_CLK = 32;

  `include "kb_build.vh"
  `include "kb_widths.vh"
  `include "kb_regs.vh"

  localparam integer LANE_W = ADC_W * SPC;
  localparam integer SAMP_BUS_W = SPC * 2 * SAMP_W;

  input wire clk;
  input wire rst_n;
  input wire run;
  input wire [4*F_SKEW_INT_W-1:0] cfg_skew_int;
  input wire [4*F_SKEW_FRAC_W-1:0] cfg_skew_frac;
  input wire [F_IC_SHIFT_W-1:0] cfg_dc_shift;
  input wire [F_IC_SHIFT_W-1:0] cfg_agc_shift;
  input wire [F_IC_SHIFT_W-1:0] cfg_gs_shift;
  input wire adc_valid;
  input wire [LANE_W-1:0] adc_xi;
  input wire [LANE_W-1:0] adc_xq;
  input wire [LANE_W-1:0] adc_yi;
  input wire [LANE_W-1:0] adc_yq;
  output wire ic_valid;
  output wire [SAMP_BUS_W-1:0] ic_x;
  output wire [SAMP_BUS_W-1:0] ic_y;
  output reg ic_underrun;
  output reg ic_sat;
  output wire ic_ready;

  localparam integer LANES = 4;
  localparam integer DSK_W = 13;
  localparam integer DC_W = 14;
  localparam integer DSK_LAT = 3;
  localparam integer LATENCY = DSK_LAT + 4;

  // input capture
  reg ic_s0_valid;
  reg ic_armed;
  reg [LANES*LANE_W-1:0] ic_s0_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_s0_valid <= 1'b0;
      ic_armed <= 1'b0;
      ic_underrun <= 1'b0;
    end else begin
      ic_s0_valid <= run & adc_valid;
      ic_armed <= run & (ic_armed | adc_valid);
      ic_underrun <= run & ic_armed & ~adc_valid;
    end
  end

  always @(posedge clk) begin
    ic_s0_data <= {adc_yq, adc_yi, adc_xq, adc_xi};
  end

  // valid through deskew, dc, agc and gram-schmidt, flushed when run drops
  reg [LATENCY-1:0] ic_valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_valid_pipe <= {LATENCY{1'b0}};
    end else if (!run) begin
      ic_valid_pipe <= {LATENCY{1'b0}};
    end else begin
      ic_valid_pipe <= {ic_valid_pipe[LATENCY-2:0], ic_s0_valid};
    end
  end

  assign ic_valid = ic_valid_pipe[LATENCY-1];

  // per-lane deskew and dc removal
  wire [LANES*DC_W*SPC-1:0] ic_dc_data;
  wire [LANES-1:0] ic_dsk_sat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [DSK_W*SPC-1:0] ic_dsk_data;

      kb_ic_deskew #(
          .SYMS_PER_CLK(SYMS_PER_CLK),
          .DSK_W(DSK_W)
      ) u_deskew (
          .clk(clk),
          .in_valid(ic_s0_valid),
          .in_data(ic_s0_data[lane*LANE_W+:LANE_W]),
          .skew_int(cfg_skew_int[4*lane+:4]),
          .skew_frac(cfg_skew_frac[8*lane+:8]),
          .out_data(ic_dsk_data),
          .sat(ic_dsk_sat[lane])
      );

      kb_ic_dc #(
          .SYMS_PER_CLK(SYMS_PER_CLK),
          .DSK_W(DSK_W),
          .DC_W(DC_W)
      ) u_dc (
          .clk(clk),
          .rst_n(rst_n),
          .run(run),
          .in_valid(ic_valid_pipe[DSK_LAT-1]),
          .in_data(ic_dsk_data),
          .shift(cfg_dc_shift),
          .out_data(ic_dc_data[lane*DC_W*SPC+:DC_W*SPC])
      );
    end
  endgenerate

  // agc and gram-schmidt per polarization
  wire ic_pol_sat_x;
  wire ic_pol_sat_y;
  wire ic_pol_ready_x;
  wire ic_pol_ready_y;

  kb_ic_pol #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .DC_W(DC_W),
      .OUT_W(SAMP_W)
  ) u_pol_x (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .in_valid(ic_valid_pipe[DSK_LAT]),
      .in_i(ic_dc_data[0*DC_W*SPC+:DC_W*SPC]),
      .in_q(ic_dc_data[1*DC_W*SPC+:DC_W*SPC]),
      .agc_shift(cfg_agc_shift),
      .gs_shift(cfg_gs_shift),
      .out_data(ic_x),
      .sat(ic_pol_sat_x),
      .ready(ic_pol_ready_x)
  );

  kb_ic_pol #(
      .SYMS_PER_CLK(SYMS_PER_CLK),
      .DC_W(DC_W),
      .OUT_W(SAMP_W)
  ) u_pol_y (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .in_valid(ic_valid_pipe[DSK_LAT]),
      .in_i(ic_dc_data[2*DC_W*SPC+:DC_W*SPC]),
      .in_q(ic_dc_data[3*DC_W*SPC+:DC_W*SPC]),
      .agc_shift(cfg_agc_shift),
      .gs_shift(cfg_gs_shift),
      .out_data(ic_y),
      .sat(ic_pol_sat_y),
      .ready(ic_pol_ready_y)
  );

  assign ic_ready = ic_pol_ready_x & ic_pol_ready_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_sat <= 1'b0;
    end else begin
      ic_sat <= run & ((|ic_dsk_sat) | ic_pol_sat_x | ic_pol_sat_y);
    end
  end

endmodule
