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
    output reg out_valid,
    output wire [2*SYM_W-1:0] decision
);

  `include "kb_enums.vh"

  localparam integer PHASOR_W = 14;
  localparam integer PHASOR_FRAC = 12;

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
    input negate;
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
      slice = (value[SYM_W-1] ^ negate) ? -level : level;
    end
  endfunction

  // The phase arrives with the symbol that enters the derotation product, two clocks ahead of
  // sym, so that its phasor is ready together with the decision.
  wire signed [PHASOR_W-1:0] dd_phasor_re;
  wire signed [PHASOR_W-1:0] dd_phasor_im;

  kb_fr_phasor #(
      .PHASOR_W(PHASOR_W)
  ) u_phasor (
      .clk(clk),
      .phase(phase),
      .out_re(dd_phasor_re),
      .out_im(dd_phasor_im)
  );

  // The phasor is exp(-j phase). The decision is held turned by -j and the phasor with its
  // parts swapped, whose product is the decision times exp(j phase), with no negation.
  reg [SYM_W-1:0] dd_s1_re;
  reg [SYM_W-1:0] dd_s1_im;
  reg dd_s1_valid;
  reg dd_s2_valid;

  always @(posedge clk) begin
    dd_s1_re <= slice(sym[2*SYM_W-1:SYM_W], known, format, 1'b0);
    dd_s1_im <= slice(sym[SYM_W-1:0], known, format, 1'b1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_s1_valid <= 1'b0;
      dd_s2_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      dd_s1_valid <= in_valid;
      dd_s2_valid <= dd_s1_valid;
      out_valid   <= dd_s2_valid;
    end
  end

  // put the carrier phase back
  wire [SYM_W-1:0] dd_re;
  wire [SYM_W-1:0] dd_im;
  // a decision level times a unit phasor stays inside the output range
  /* verilator lint_off UNUSEDSIGNAL */
  wire dd_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_cmul #(
      .A_W  (SYM_W),
      .B_W  (PHASOR_W),
      .P_W  (SYM_W),
      .SHIFT(PHASOR_FRAC)
  ) u_back (
      .clk (clk),
      .a_re(dd_s1_re),
      .a_im(dd_s1_im),
      .b_re(dd_phasor_im),
      .b_im(dd_phasor_re),
      .p_re(dd_re),
      .p_im(dd_im),
      .sat (dd_sat)
  );

  assign decision = {dd_im, dd_re};

endmodule
