module kb_add_tree #(
    parameter integer IN_W   = 1,
    parameter integer INPUTS = 32,
    parameter integer STAGES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [INPUTS*IN_W-1:0] din,
    output wire [IN_W+$clog2(INPUTS)-1:0] sum
);

  localparam integer LEVELS = $clog2(INPUTS);

  // offset of a level in a flat bus whose nodes grow by one bit a level
  function integer level_base;
    input integer leaves;
    input integer leaf_w;
    input integer level;
    integer k;
    begin
      level_base = 0;
      for (k = 0; k < level; k = k + 1) level_base = level_base + (leaves >> k) * (leaf_w + k);
    end
  endfunction

  // The STAGES registers close the levels that split the tree evenly. The sum
  // therefore leaves STAGES clocks after din, and the last level is registered.
  function stage_end;
    input integer level;
    input integer levels;
    input integer stages;
    begin
      stage_end = ((stages * level) / levels) != ((stages * (level - 1)) / levels);
    end
  endfunction

  wire [level_base(INPUTS, IN_W, LEVELS+1)-1:0] tree;

  assign tree[INPUTS*IN_W-1:0] = din;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODE_W = IN_W + level - 1;
      localparam integer IN_BASE = level_base(INPUTS, IN_W, level - 1);
      localparam integer OUT_BASE = level_base(INPUTS, IN_W, level);
      for (node = 0; node < (INPUTS >> level); node = node + 1) begin : g_node
        wire [NODE_W:0] node_sum = {1'b0, tree[IN_BASE+2*node*NODE_W+:NODE_W]} +
            {1'b0, tree[IN_BASE+(2*node+1)*NODE_W+:NODE_W]};
        if (stage_end(level, LEVELS, STAGES)) begin : g_reg
          reg [NODE_W:0] node_q;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) node_q <= {(NODE_W + 1) {1'b0}};
            else node_q <= node_sum;
          end
          assign tree[OUT_BASE+node*(NODE_W+1)+:NODE_W+1] = node_q;
        end else begin : g_comb
          assign tree[OUT_BASE+node*(NODE_W+1)+:NODE_W+1] = node_sum;
        end
      end
    end
  endgenerate

  assign sum = tree[level_base(INPUTS, IN_W, LEVELS)+:IN_W+LEVELS];

endmodule
