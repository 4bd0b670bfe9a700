module kb_ea_pow_tree (
    clk,
    in_sq,
    out_sum
);

  parameter integer SYMS_PER_CLK = 32;
  parameter integer IN_W = 24;

  `include "kb_build.vh"

  localparam integer NUM_SYM = 2 * S;
  localparam integer LEVELS = LOG2_S + 1;
  localparam integer TREE_W = IN_W + LEVELS;

  input wire clk;
  input wire [2*NUM_SYM*IN_W-1:0] in_sq;
  output wire [TREE_W-1:0] out_sum;

  // |e|^2 per symbol, then one level per clock
  reg [NUM_SYM*IN_W-1:0] ea_pow_mag_s2;
  wire [TREE_W*NUM_SYM-1:0] ea_pow_tree[0:LEVELS];

  genvar j;
  genvar lvl;
  generate
    for (j = 0; j < NUM_SYM; j = j + 1) begin : g_leaf
      always @(posedge clk) begin
        ea_pow_mag_s2[IN_W*j+:IN_W] <= in_sq[IN_W*(2*j)+:IN_W] + in_sq[IN_W*(2*j+1)+:IN_W];
      end

      assign ea_pow_tree[0][TREE_W*j+:TREE_W] = {{LEVELS{1'b0}}, ea_pow_mag_s2[IN_W*j+:IN_W]};
    end

    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin : g_level
      localparam integer COUNT = NUM_SYM >> (lvl + 1);
      reg [TREE_W*COUNT-1:0] sum_q;

      for (j = 0; j < COUNT; j = j + 1) begin : g_node
        always @(posedge clk) begin
          sum_q[TREE_W*j+:TREE_W] <= ea_pow_tree[lvl][TREE_W*(2*j)+:TREE_W] +
              ea_pow_tree[lvl][TREE_W*(2*j+1)+:TREE_W];
        end
      end

      assign ea_pow_tree[lvl+1][TREE_W*COUNT-1:0] = sum_q;
      if (COUNT < NUM_SYM) begin : g_pad
        assign ea_pow_tree[lvl+1][TREE_W*NUM_SYM-1:TREE_W*COUNT] = {(TREE_W * (NUM_SYM - COUNT)) {1'b0}};
      end
    end
  endgenerate

  assign out_sum = ea_pow_tree[LEVELS][TREE_W-1:0];

endmodule
