module kb_fr_recip (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [7:0] divisor,
    output reg ready,
    output reg [16:0] recip
);

  localparam integer Q_W = 18;

  // restoring division of 2^17 by the lag, one quotient bit per clock
  reg [4:0] recip_step;
  reg [7:0] recip_rem;
  reg [Q_W-1:0] recip_quot;
  reg [7:0] recip_div;
  reg recip_busy;
  wire [8:0] recip_trial = {recip_rem, recip_quot[Q_W-1]};
  wire recip_fits = recip_trial >= {1'b0, recip_div};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_busy <= 1'b0;
      recip_step <= 5'd0;
      recip_rem <= 8'd0;
      recip_quot <= {Q_W{1'b0}};
      recip_div <= 8'd1;
      ready <= 1'b0;
      recip <= 17'd0;
    end else if (start) begin
      recip_busy <= 1'b1;
      recip_step <= 5'd0;
      recip_rem <= 8'd0;
      recip_quot <= {1'b1, {(Q_W - 1) {1'b0}}};
      recip_div <= (divisor == 8'd0) ? 8'd1 : divisor;
      ready <= 1'b0;
    end else if (recip_busy) begin
      recip_rem  <= recip_fits ? recip_trial[7:0] - recip_div : recip_trial[7:0];
      recip_quot <= {recip_quot[Q_W-2:0], recip_fits};
      recip_step <= recip_step + 5'd1;
      if (recip_step == Q_W[4:0] - 5'd1) begin
        recip_busy <= 1'b0;
        ready <= 1'b1;
        recip <= ({recip_quot[Q_W-3:0], recip_fits} + 17'd1) >> 1;
      end
    end
  end

endmodule
