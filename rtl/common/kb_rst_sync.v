module kb_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg sync_q;
  reg out_q;

  // asynchronous assert, synchronous release
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 1'b0;
      out_q  <= 1'b0;
    end else begin
      sync_q <= 1'b1;
      out_q  <= sync_q;
    end
  end

  assign rst_n_out = out_q;

endmodule
