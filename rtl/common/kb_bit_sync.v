module kb_bit_sync #(
    parameter integer W = 1,
    parameter integer STAGES = 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  // a multi-bit d must be gray coded or quasi-static
  reg [W-1:0] sync_q[0:STAGES-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < STAGES; i = i + 1) begin
        sync_q[i] <= {W{1'b0}};
      end
    end else begin
      sync_q[0] <= d;
      for (i = 1; i < STAGES; i = i + 1) begin
        sync_q[i] <= sync_q[i-1];
      end
    end
  end

  assign q = sync_q[STAGES-1];

endmodule
