module kb_cpr_delay #(
    parameter integer WIDTH  = 87,
    parameter integer STAGES = 14
) (
    input wire clk,
    input wire advance,
    input wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] first,
    output wire [WIDTH-1:0] last
);

  // one stage per word, holding while advance is low
  genvar k;
  generate
    for (k = 1; k <= STAGES; k = k + 1) begin : g_stage
      reg  [WIDTH-1:0] lane_q;
      wire [WIDTH-1:0] lane_d;
      if (k == 1) begin : g_first
        assign lane_d = din;
      end else begin : g_later
        assign lane_d = g_stage[k-1].lane_q;
      end
      always @(posedge clk) begin
        if (advance) begin
          lane_q <= lane_d;
        end
      end
    end
  endgenerate

  assign first = g_stage[1].lane_q;
  assign last  = g_stage[STAGES].lane_q;

endmodule
