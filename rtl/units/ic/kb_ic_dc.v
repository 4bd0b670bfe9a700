module kb_ic_dc #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DSK_W = 13,
    parameter integer DC_W = 14
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            run,
    input  wire                            in_valid,
    input  wire [DSK_W*2*SYMS_PER_CLK-1:0] in_data,
    input  wire [                     3:0] shift,
    output reg  [ DC_W*2*SYMS_PER_CLK-1:0] out_data
);

  `include "kb_build.vh"

  localparam integer ACC_FRAC = 16;
  localparam integer ACC_W = DSK_W + ACC_FRAC;
  localparam integer SUM_W = DC_W + 8;
  localparam integer LEVELS = (SPC >= 256) ? 4 : (SPC >= 64) ? 3 : (SPC >= 16) ? 2 : 1;
  localparam integer STEP_W = SUM_W + ACC_FRAC;
  localparam integer NEXT_W = STEP_W + 1;
  localparam integer SHAMT_BASE = LOG2_S + 1;
  localparam signed [NEXT_W-1:0] ACC_MAX = {{(NEXT_W - ACC_W + 1) {1'b0}}, {(ACC_W - 1) {1'b1}}};
  localparam signed [NEXT_W-1:0] ACC_MIN = {{(NEXT_W - ACC_W + 1) {1'b1}}, {(ACC_W - 1) {1'b0}}};

  reg signed  [ACC_W-1:0] dc_acc;
  wire signed [DSK_W-1:0] dc_estimate = dc_acc[ACC_W-1:ACC_FRAC];

  // subtract the estimate
  genvar sample;
  generate
    for (sample = 0; sample < SPC; sample = sample + 1) begin : g_sample
      wire signed [DSK_W-1:0] dc_in = in_data[sample*DSK_W+:DSK_W];
      wire signed [ DC_W-1:0] dc_diff = dc_in - dc_estimate;
      always @(posedge clk) begin
        out_data[sample*DC_W+:DC_W] <= dc_diff;
      end
    end
  endgenerate

  // block sum of the corrected samples
  wire [SUM_W-1:0] dc_sum;

  kb_ic_sum #(
      .COUNT(SPC),
      .IN_W (DC_W),
      .OUT_W(SUM_W)
  ) u_sum (
      .clk (clk),
      .din (out_data),
      .dout(dc_sum)
  );

  reg [LEVELS:0] dc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid <= {(LEVELS + 1) {1'b0}};
    end else begin
      dc_valid <= {dc_valid[LEVELS-1:0], in_valid & run};
    end
  end

  // mean times 2^-shift
  wire signed [STEP_W-1:0] dc_sum_wide = {dc_sum, {ACC_FRAC{1'b0}}};
  wire [31:0] dc_shamt = SHAMT_BASE + {28'd0, shift};
  wire signed [STEP_W-1:0] dc_step = dc_sum_wide >>> dc_shamt;
  wire signed [NEXT_W-1:0] dc_acc_wide = {{(NEXT_W - ACC_W) {dc_acc[ACC_W-1]}}, dc_acc};
  wire signed [NEXT_W-1:0] dc_next = dc_acc_wide + {dc_step[STEP_W-1], dc_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc <= {ACC_W{1'b0}};
    end else if (!run) begin
      dc_acc <= {ACC_W{1'b0}};
    end else if (dc_valid[LEVELS]) begin
      if (dc_next > ACC_MAX) begin
        dc_acc <= ACC_MAX[ACC_W-1:0];
      end else if (dc_next < ACC_MIN) begin
        dc_acc <= ACC_MIN[ACC_W-1:0];
      end else begin
        dc_acc <= dc_next[ACC_W-1:0];
      end
    end
  end

endmodule
