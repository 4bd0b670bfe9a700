module kb_round_sat #(
    parameter integer IN_W  = 24,
    parameter integer OUT_W = 16,
    parameter integer SHIFT = 8
) (
    input  wire [ IN_W-1:0] din,
    output wire [OUT_W-1:0] dout,
    output wire             sat
);

  // one guard bit so that adding the half never wraps
  localparam integer SUM_W = IN_W + 1;
  localparam integer SHIFTED_W = SUM_W - SHIFT;
  localparam [SUM_W-1:0] HALF = (SHIFT > 0) ? ({{(SUM_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1)) : {SUM_W{1'b0}};
  localparam [OUT_W-1:0] MAX_OUT = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam [OUT_W-1:0] MIN_OUT = {1'b1, {(OUT_W - 1) {1'b0}}};

  // the bits below the rounding point are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    SUM_W-1:0] sum = {din[IN_W-1], din} + HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFTED_W-1:0] shifted = sum[SUM_W-1:SHIFT];

  generate
    if (SHIFTED_W > OUT_W) begin : g_sat
      // in range when every bit above the output sign equals the sign
      wire [SHIFTED_W-OUT_W:0] top = shifted[SHIFTED_W-1:OUT_W-1];
      wire in_range = (&top) | ~(|top);
      assign sat  = ~in_range;
      assign dout = in_range ? shifted[OUT_W-1:0] : (shifted[SHIFTED_W-1] ? MIN_OUT : MAX_OUT);
    end else begin : g_wide
      assign sat  = 1'b0;
      assign dout = {{(OUT_W - SHIFTED_W) {shifted[SHIFTED_W-1]}}, shifted};
    end
  endgenerate

endmodule
