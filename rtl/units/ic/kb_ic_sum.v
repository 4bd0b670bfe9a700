module kb_ic_sum #(
    parameter integer COUNT = 64,
    parameter integer IN_W  = 16,
    parameter integer OUT_W = 22
) (
    input  wire                  clk,
    input  wire [COUNT*IN_W-1:0] din,
    output wire [     OUT_W-1:0] dout
);

  localparam integer LEVELS = (COUNT >= 256) ? 4 : (COUNT >= 64) ? 3 : (COUNT >= 16) ? 2 : 1;
  localparam integer TOTAL_W = (LEVELS + 1) * COUNT * OUT_W;

  // level l holds COUNT/4^l partial sums and leaves the rest of its slot unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOTAL_W-1:0] sum_level;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar level;
  genvar index;
  generate
    for (index = 0; index < COUNT; index = index + 1) begin : g_extend
      assign sum_level[index*OUT_W+:OUT_W] = {
        {(OUT_W - IN_W) {din[index*IN_W+IN_W-1]}}, din[index*IN_W+:IN_W]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer BASE_IN = level * COUNT * OUT_W;
      localparam integer BASE_OUT = (level + 1) * COUNT * OUT_W;
      localparam integer GROUPS = COUNT >> (2 * (level + 1));
      for (index = 0; index < GROUPS; index = index + 1) begin : g_group
        reg [OUT_W-1:0] sum_q;
        always @(posedge clk) begin
          sum_q <= sum_level[BASE_IN+(4*index)*OUT_W+:OUT_W]
              + sum_level[BASE_IN+(4*index+1)*OUT_W+:OUT_W]
              + sum_level[BASE_IN+(4*index+2)*OUT_W+:OUT_W]
              + sum_level[BASE_IN+(4*index+3)*OUT_W+:OUT_W];
        end
        assign sum_level[BASE_OUT+index*OUT_W+:OUT_W] = sum_q;
      end
      // entries past the last group of this level are never read
      if (GROUPS < COUNT) begin : g_fill
        assign sum_level[BASE_OUT+GROUPS*OUT_W+:(COUNT-GROUPS)*OUT_W] = {((COUNT - GROUPS) * OUT_W) {1'b0}};
      end
    end
  endgenerate

  assign dout = sum_level[LEVELS*COUNT*OUT_W+:OUT_W];

endmodule
