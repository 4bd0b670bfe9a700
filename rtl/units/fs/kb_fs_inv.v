module kb_fs_inv #(
    parameter integer SYMS_PER_CLK = 32,
    parameter integer DELAY_W = 7
) (
    input wire clk,
    input wire rst_n,
    input wire set_lock,
    input wire set_swap,
    input wire set_conj_x,
    input wire set_conj_y,
    input wire [DELAY_W-1:0] set_delay_x,
    input wire [DELAY_W-1:0] set_delay_y,
    input wire cpr_dd_valid,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_x,
    input wire [SYMS_PER_CLK*2*12-1:0] cpr_dd_y,
    output reg fs_dd_valid,
    output reg [SYMS_PER_CLK*2*12-1:0] fs_dd_x,
    output reg [SYMS_PER_CLK*2*12-1:0] fs_dd_y
);

  // shared definitions, each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "kb_build.vh"
  `include "kb_widths.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = S * 2 * SYM_W;

  integer k;

  reg inv_valid_s1;
  reg inv_valid_s2;
  reg [WORD_W-1:0] inv_x_s1;
  reg [WORD_W-1:0] inv_y_s1;
  reg [DELAY_W-1:0] inv_back_x;
  reg [DELAY_W-1:0] inv_back_y;

  // the first two words after a lock hold symbols that were never sent
  reg [1:0] inv_fill;
  reg inv_full_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_s1 <= 1'b0;
      inv_valid_s2 <= 1'b0;
      inv_fill <= 2'd0;
      inv_full_s2 <= 1'b0;
      fs_dd_valid <= 1'b0;
    end else begin
      inv_valid_s1 <= cpr_dd_valid;
      inv_valid_s2 <= inv_valid_s1;
      if (!set_lock) inv_fill <= 2'd0;
      else if (inv_valid_s1 && inv_fill != 2'd2) inv_fill <= inv_fill + 2'd1;
      if (inv_valid_s1) inv_full_s2 <= inv_fill == 2'd2;
      fs_dd_valid <= inv_valid_s2 & inv_full_s2 & set_lock;
    end
  end

  // the two rotations add up to exactly two words
  always @(posedge clk) begin
    inv_x_s1   <= cpr_dd_x;
    inv_y_s1   <= cpr_dd_y;
    inv_back_x <= 2 * S[DELAY_W-1:0] - set_delay_x;
    inv_back_y <= 2 * S[DELAY_W-1:0] - set_delay_y;
  end

  wire [WORD_W-1:0] inv_x_s2;
  wire [WORD_W-1:0] inv_y_s2;

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_x (
      .clk(clk),
      .in_valid(inv_valid_s1),
      .in_delay(inv_back_x),
      .in_data(inv_x_s1),
      .out_data(inv_x_s2)
  );

  kb_fs_rot #(
      .LANES  (S),
      .ELEM_W (2 * SYM_W),
      .SHIFT_W(DELAY_W)
  ) u_rot_y (
      .clk(clk),
      .in_valid(inv_valid_s1),
      .in_delay(inv_back_y),
      .in_data(inv_y_s1),
      .out_data(inv_y_s2)
  );

  // undo conjugation, then the swap
  reg [WORD_W-1:0] inv_x_conj;
  reg [WORD_W-1:0] inv_y_conj;
  reg [ SYM_W-1:0] part;

  always @* begin
    inv_x_conj = inv_x_s2;
    inv_y_conj = inv_y_s2;
    part = {SYM_W{1'b0}};
    for (k = 0; k < S; k = k + 1) begin
      if (set_conj_x) begin
        part = inv_x_s2[2*SYM_W*k+SYM_W+:SYM_W];
        inv_x_conj[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
      if (set_conj_y) begin
        part = inv_y_s2[2*SYM_W*k+SYM_W+:SYM_W];
        inv_y_conj[2*SYM_W*k+SYM_W+:SYM_W] = (part == {1'b1, {(SYM_W - 1) {1'b0}}}) ?
            {1'b0, {(SYM_W - 1) {1'b1}}} : -part;
      end
    end
  end

  always @(posedge clk) begin
    fs_dd_x <= set_swap ? inv_y_conj : inv_x_conj;
    fs_dd_y <= set_swap ? inv_x_conj : inv_y_conj;
  end

endmodule
