module kb_ea_etx (
    clk,
    rst_n,
    scale,
    in_valid,
    in_tag,
    in_x,
    in_y,
    out_valid,
    out_x,
    out_y,
    next_tag,
    sat
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer ERR_W = 16;
  parameter integer TAG_AW = 6;

  `include "kb_build.vh"

  localparam integer QUEUE_AW = 5;
  localparam integer QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam integer LANE_BUS_W = S * 2 * ERR_W;
  localparam integer HALF_BUS_W = NHALF * 2 * ERR_W;
  localparam integer PAD_W = (S / 2) * 2 * ERR_W;

  input wire clk;
  input wire rst_n;
  input wire [LOG2_NHALF-1:0] scale;
  input wire in_valid;
  input wire [TAG_AW-1:0] in_tag;
  input wire [LANE_BUS_W-1:0] in_x;
  input wire [LANE_BUS_W-1:0] in_y;
  output wire out_valid;
  output wire [HALF_BUS_W-1:0] out_x;
  output wire [HALF_BUS_W-1:0] out_y;
  output wire [TAG_AW-1:0] next_tag;
  output reg sat;

  wire ea_etx_sat_x;
  wire ea_etx_sat_y;

  // the two transforms run in lockstep
  /* verilator lint_off UNUSEDSIGNAL */
  wire ea_etx_valid_y;
  /* verilator lint_on UNUSEDSIGNAL */

  // error blocks, S errors centred in N/2 points
  wire [HALF_BUS_W-1:0] ea_etx_blk_x = {{PAD_W{1'b0}}, in_x, {PAD_W{1'b0}}};
  wire [HALF_BUS_W-1:0] ea_etx_blk_y = {{PAD_W{1'b0}}, in_y, {PAD_W{1'b0}}};

  kb_fft #(
      .NPTS(NHALF),
      .W(ERR_W),
      .INVERSE(0)
  ) u_fft_x (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .scale(scale),
      .in_data(ea_etx_blk_x),
      .out_valid(out_valid),
      .out_data(out_x),
      .sat(ea_etx_sat_x)
  );

  kb_fft #(
      .NPTS(NHALF),
      .W(ERR_W),
      .INVERSE(0)
  ) u_fft_y (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .scale(scale),
      .in_data(ea_etx_blk_y),
      .out_valid(ea_etx_valid_y),
      .out_data(out_y),
      .sat(ea_etx_sat_y)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat <= 1'b0;
    end else begin
      sat <= ea_etx_sat_x | ea_etx_sat_y;
    end
  end

  // tags of the blocks inside the transform, oldest first
  reg [  TAG_AW-1:0] ea_etx_queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_AW-1:0] ea_etx_wptr;
  reg [QUEUE_AW-1:0] ea_etx_rptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_etx_wptr <= {QUEUE_AW{1'b0}};
      ea_etx_rptr <= {QUEUE_AW{1'b0}};
    end else begin
      if (in_valid) begin
        ea_etx_wptr <= ea_etx_wptr + 1'b1;
      end
      if (out_valid) begin
        ea_etx_rptr <= ea_etx_rptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ea_etx_queue[ea_etx_wptr] <= in_tag;
    end
  end

  // the spectrum RAM reads a clock late, so the tag of the next block out is presented a clock
  // early. the transform takes well over one clock, so that block is always queued by then.
  wire [QUEUE_AW-1:0] ea_etx_head = out_valid ? ea_etx_rptr + 1'b1 : ea_etx_rptr;

  assign next_tag = ea_etx_queue[ea_etx_head];

endmodule
