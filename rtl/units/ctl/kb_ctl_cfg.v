module kb_ctl_cfg #(
    parameter integer CFG_W = 704,
    parameter [CFG_W-1:0] CFG_RESET = {CFG_W{1'b0}}
) (
    input wire clk,
    input wire rst_n,

    input  wire             cfg_shadow_valid,
    input  wire [CFG_W-1:0] cfg_shadow,
    input  wire             cfg_link,
    output wire             cfg_promote,

    input wire fs_lock,
    input wire fs_train_word,

    output reg [CFG_W-1:0] cfg_active,
    output reg             cfg_epoch,
    output reg             cfg_loaded
);

  reg cfg_pend_q;

  // shadow to active, at a training word while frame-locked and at once otherwise
  assign cfg_promote = cfg_pend_q & cfg_link & (fs_train_word | ~fs_lock);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pend_q <= 1'b0;
    end else if (!cfg_link || cfg_promote) begin
      cfg_pend_q <= 1'b0;
    end else if (cfg_shadow_valid) begin
      cfg_pend_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_active <= CFG_RESET;
      cfg_epoch  <= 1'b0;
      cfg_loaded <= 1'b0;
    end else if (cfg_promote) begin
      cfg_active <= cfg_shadow;
      cfg_epoch  <= ~cfg_epoch;
      cfg_loaded <= 1'b1;
    end
  end

endmodule
