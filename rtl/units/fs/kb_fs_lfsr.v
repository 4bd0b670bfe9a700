module kb_fs_lfsr #(
    parameter integer TAP = 13,
    parameter integer NBITS = 64,
    parameter integer NPAIRS = 2
) (
    input  wire [             14:0] state,
    output reg  [        NBITS-1:0] bits,
    output reg  [             14:0] state_after,
    output reg  [15*(NPAIRS+1)-1:0] state_pairs
);

  localparam integer NSTEPS = (NBITS > 2 * NPAIRS) ? NBITS : 2 * NPAIRS;

  reg [14:0] walk;
  integer k;

  // unrolled steps, output bit is s[14] before each shift
  always @* begin
    walk = state;
    bits = {NBITS{1'b0}};
    state_after = state;
    state_pairs = {(15 * (NPAIRS + 1)) {1'b0}};
    for (k = 0; k < NSTEPS; k = k + 1) begin
      if (k % 2 == 0 && k / 2 <= NPAIRS) state_pairs[15*(k/2)+:15] = walk;
      if (k < NBITS) bits[k] = walk[14];
      walk = {walk[13:0], walk[14] ^ walk[TAP]};
      if (k + 1 == NBITS) state_after = walk;
    end
    if (NSTEPS == 2 * NPAIRS) state_pairs[15*NPAIRS+:15] = walk;
  end

endmodule
