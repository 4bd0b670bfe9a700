module kb_cpr_dd #(
    parameter integer SYM_W = 12,
    parameter integer PH_W  = 16
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire [2*SYM_W-1:0] sym,
    input wire known,
    input wire [1:0] format,
    input wire [PH_W-1:0] phase,
    output wire out_valid,
    output wire [2*SYM_W-1:0] decision
);

  `include "kb_enums.vh"

  // levels and decision edges in units of 2^-9
  localparam [SYM_W-1:0] LEVEL_QPSK = 362;
  localparam [SYM_W-1:0] LEVEL_16_1 = 162;
  localparam [SYM_W-1:0] LEVEL_16_3 = 486;
  localparam [SYM_W-1:0] EDGE_16 = 324;
  localparam [SYM_W-1:0] LEVEL_64_1 = 79;
  localparam [SYM_W-1:0] LEVEL_64_3 = 237;
  localparam [SYM_W-1:0] LEVEL_64_5 = 395;
  localparam [SYM_W-1:0] LEVEL_64_7 = 553;
  localparam [SYM_W-1:0] EDGE_64_2 = 158;
  localparam [SYM_W-1:0] EDGE_64_4 = 316;
  localparam [SYM_W-1:0] EDGE_64_6 = 474;

  function [SYM_W-1:0] slice;
    input [SYM_W-1:0] value;
    input is_known;
    input [1:0] fmt;
    reg [SYM_W-1:0] mag;
    reg [SYM_W-1:0] level;
    begin
      mag = value[SYM_W-1] ? -value : value;
      if (is_known || fmt == FMT_QPSK) level = LEVEL_QPSK;
      else if (fmt == FMT_QAM16) level = (mag < EDGE_16) ? LEVEL_16_1 : LEVEL_16_3;
      else if (mag < EDGE_64_2) level = LEVEL_64_1;
      else if (mag < EDGE_64_4) level = LEVEL_64_3;
      else if (mag < EDGE_64_6) level = LEVEL_64_5;
      else level = LEVEL_64_7;
      slice = value[SYM_W-1] ? -level : level;
    end
  endfunction

  reg [SYM_W-1:0] dd_s1_re;
  reg [SYM_W-1:0] dd_s1_im;
  reg [PH_W-1:0] dd_s1_phase;
  reg dd_s1_valid;

  always @(posedge clk) begin
    dd_s1_re <= slice(sym[SYM_W-1:0], known, format);
    dd_s1_im <= slice(sym[2*SYM_W-1:SYM_W], known, format);
    dd_s1_phase <= phase;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_s1_valid <= 1'b0;
    end else begin
      dd_s1_valid <= in_valid;
    end
  end

  // put the carrier phase back
  wire [SYM_W-1:0] dd_re;
  wire [SYM_W-1:0] dd_im;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PH_W-1:0] dd_rest;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_cordic #(
      .W(SYM_W),
      .PW(PH_W),
      .VECTORING(0)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dd_s1_valid),
      .x_in(dd_s1_re),
      .y_in(dd_s1_im),
      .z_in(dd_s1_phase),
      .out_valid(out_valid),
      .x_out(dd_re),
      .y_out(dd_im),
      .z_out(dd_rest)
  );

  assign decision = {dd_im, dd_re};

endmodule
